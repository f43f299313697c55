module eph_cover
  import eph_pkg::*;
  import eph_regs_pkg::*;
  import eph_tb_pkg::*;
#(
    parameter int Streams = 8,
    parameter bit Ecc = 0,
    localparam int PhaseBits = Ecc ? 2 * EccBeatBits : DfiDataWidth
) (
    input logic clk,
    input logic rst_n,

    input logic [Streams-1:0] stream_valid,
    input logic [Streams-1:0][255:0] stream_record,
    input logic [Streams-1:0][63:0] stream_heartbeat,

    input logic awvalid,
    input logic awready,
    input logic [AddrWidth-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic wvalid,
    input logic wready,
    input logic [AxiStrbWidth-1:0] wstrb,
    input logic bvalid,
    input logic bready,
    input logic [1:0] bresp,
    input logic arvalid,
    input logic arready,
    input logic [AddrWidth-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic rvalid,
    input logic rready,
    input logic [1:0] rresp,
    input logic rlast,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,

    input logic [DfiPhases-1:0][3:0] dfi_cmd,
    input logic [DfiPhases-1:0][BankGroupBits-1:0] dfi_bg,
    input logic [DfiPhases-1:0][BankIndexBits-1:0] dfi_bank,
    input logic [DfiPhases-1:0][DfiAddrWidth-1:0] dfi_addr,
    input logic [DfiPhases-1:0] dfi_wrdata_en,
    input logic [DfiPhases-1:0][PhaseBits-1:0] dfi_wrdata,
    input logic [DfiPhases-1:0][DfiMaskWidth-1:0] dfi_wrdata_mask,
    input logic dfi_phyupd_req,

    // settings the testbench loaded
    input eph_hash_t hash,
    input eph_policy_t policy,
    input eph_timing_t timing,
    input eph_buffer_cfg_t buffer
);

  typedef enum int {
    PhaseActive,
    PhaseClosing,
    PhaseEntering,
    PhasePowerDown,
    PhaseSelfRefresh,
    PhaseExiting
  } power_phase_e;

  typedef enum int {
    LookupNone,
    LookupForward,
    LookupBlocked
  } lookup_e;

  typedef enum int {
    WorkNone,
    WorkHost,
    WorkArm,
    WorkRunInit
  } work_e;

  typedef struct {
    longint key;
    bit full;
    int serial;
    longint cycle;
    int readers;
    bit issued;
  } write_entry_t;

  typedef struct {
    longint key;
    int serial;
    longint cycle;
    int write_serial;
    bit forwarded;
    bit issued;
  } read_entry_t;

  typedef struct {
    logic [AddrWidth-1:0] addr;
    int len;
    logic [1:0] burst;
    int error;
    int beat;
    bit half[2];
    int serial;
    int slverr_beats;
    int okay_beats;
  } burst_t;

  localparam int ErrorNone = 0;
  localparam int ErrorFixed = 1;
  localparam int ErrorSize = 2;
  localparam int ErrorWrapLength = 3;
  localparam int ErrorWrapAlign = 4;
  localparam int ErrorInit = 5;
  localparam int ErrorDecode = 6;
  localparam int SilentCycles = 256;

  // host port
  covergroup cg_burst with function sample(bit write, logic [1:0] kind, int len, int half);
    direction: coverpoint write {bins read = {0}; bins write = {1};}
    burst: coverpoint kind {bins incr = {BurstIncr}; bins wrap = {BurstWrap};}
    direction_x_burst: cross direction, burst;
    wrap_length: coverpoint len iff (kind == BurstWrap) {
      bins beats_2 = {1}; bins beats_4 = {3}; bins beats_8 = {7}; bins beats_16 = {15};
    }
    half_chunk: coverpoint half {bins start = {1}; bins finish = {2}; bins wrap_point = {3};}
    direction_x_half: cross direction, half_chunk;
  endgroup

  covergroup cg_lookup with function sample(lookup_e outcome);
    outcome: coverpoint outcome {
      bins none = {LookupNone}; bins forwarded = {LookupForward}; bins blocked = {LookupBlocked};
    }
  endgroup

  covergroup cg_forward with function sample(int pins, bit near_full, bit near_partial,
                                             bit unblocked);
    pin_count: coverpoint pins {bins one = {1}; bins two = {2}; bins more = {[3:$]};}
    lookup_meets_full_write: coverpoint near_full {bins seen = {1};}
    lookup_meets_partial_write: coverpoint near_partial {bins seen = {1};}
    unblocked_on_issue: coverpoint unblocked {bins seen = {1};}
  endgroup

  covergroup cg_axi_error with function sample(bit write, int kind);
    direction: coverpoint write {bins read = {0}; bins write = {1};}
    kind: coverpoint kind {
      bins fixed = {ErrorFixed}; bins size = {ErrorSize}; bins wrap_length = {ErrorWrapLength};
      bins wrap_align = {ErrorWrapAlign}; bins before_init = {ErrorInit};
      bins decode = {ErrorDecode};
    }
    direction_x_kind: cross direction, kind;
  endgroup

  // registers
  covergroup cg_apb with function sample(int slverr_case, int refusal, int hi_changed);
    slverr_case: coverpoint slverr_case {
      bins unmapped = {1}; bins read_only = {2}; bins locked = {3}; bins init_refused = {4};
      bins command = {5};
    }
    refusal: coverpoint refusal {
      bins locked = {1}; bins timing = {2}; bins refresh_mode = {3}; bins buffer = {4};
      bins policy = {5}; bins no_timing = {6}; bins no_init = {7}; bins arm_size = {8};
      bins not_armed = {9}; bins command = {10};
    }
    hi_after_changed_lo: coverpoint hi_changed {bins seen = {1};}
  endgroup

  // DFI commands
  covergroup cg_command with function sample(eph_cmd_e cmd, int slot, int bg);
    command: coverpoint cmd {bins act = {CmdAct}; bins rd = {CmdRd}; bins wr = {CmdWr}; bins pre = {CmdPre};}
    slot: coverpoint slot {bins slot[] = {[0:3]};}
    command_x_slot: cross command, slot;
    column: coverpoint cmd {bins rd = {CmdRd}; bins wr = {CmdWr};}
    bank_group: coverpoint bg {bins bg[] = {[0:7]};}
    column_x_bank_group: cross column, bank_group;
  endgroup

  covergroup cg_pair with function sample(eph_cmd_e column, eph_cmd_e row);
    column: coverpoint column {bins rd = {CmdRd}; bins wr = {CmdWr};}
    row: coverpoint row {bins act = {CmdAct}; bins pre = {CmdPre};}
    column_x_row: cross column, row;
  endgroup

  covergroup cg_refresh with function sample(int debt_class, int round, int held_pre);
    debt: coverpoint debt_class {bins pulled_in = {0}; bins owed = {1}; bins at_limit = {2};}
    round: coverpoint round {
      bins refsb_first = {1}; bins refsb_middle = {2}; bins refsb_completing = {3};
      bins refab_between = {4};
    }
    pre_after_column: coverpoint held_pre {bins seen = {1};}
  endgroup

  // capture
  covergroup cg_merge with function sample(int tie_level, int bound_level, int ended_level);
    tie: coverpoint tie_level {bins level[] = {[0:2]};}
    heartbeat_bound: coverpoint bound_level {bins level[] = {[0:2]};}
    ended_stream: coverpoint ended_level {bins level[] = {[0:2]};}
  endgroup

  covergroup cg_flags with function sample(int bit_index, bit value);
    flag_bit: coverpoint bit_index {bins index[] = {[0:15]};}
    value: coverpoint value {bins clear = {0}; bins set = {1};}
    flag_bit_x_value: cross flag_bit, value;
  endgroup

  // FIFO occupancy, the holding register, the tag window and the mode switches are sampled
  // inside the block (eph_cover_bind.sv)
  covergroup cg_marker with function sample(bit flagged);
    marker_flag: coverpoint flagged {bins clear = {0}; bins set = {1};}
  endgroup

  covergroup cg_capture with function sample(int trigger_place, int advance);
    trigger: coverpoint trigger_place {
      bins last_slot = {1}; bins wrap = {2}; bins wrap_refreshing = {3};
    }
    commit_step: coverpoint advance {bins short_step = {[1:63]}; bins long_gap = {[64:$]};}
  endgroup

  covergroup cg_flush with function sample(bit waiting, bit arriving, bit episode);
    records_waiting: coverpoint waiting {bins seen = {1};}
    records_arriving: coverpoint arriving {bins seen = {1};}
    loss_episode: coverpoint episode {bins seen = {1};}
  endgroup

  covergroup cg_reset with function sample(eph_cap_state_e state, power_phase_e power);
    capture_state: coverpoint state {
      bins idle = {CapIdle}; bins armed = {CapArmed}; bins triggered = {CapTriggered};
      bins stopping = {CapStopping}; bins done = {CapDone};
    }
    power_state: coverpoint power {
      bins active = {PhaseActive}; bins power_down = {PhasePowerDown};
      bins self_refresh = {PhaseSelfRefresh};
    }
  endgroup

  // power, init and update
  covergroup cg_power with function sample(int work_phase, int exit_cause, int update_phase,
                                           int intervals);
    work: coverpoint work_phase {
      bins closing = {PhaseClosing}; bins entering = {PhaseEntering};
      bins power_down = {PhasePowerDown}; bins self_refresh = {PhaseSelfRefresh};
    }
    exit_cause: coverpoint exit_cause {
      bins pd_host = {WorkHost}; bins pd_refresh = {WorkNone}; bins sr_host = {4 + WorkHost};
      bins sr_arm = {4 + WorkArm}; bins sr_run_init = {4 + WorkRunInit};
    }
    update: coverpoint update_phase {
      bins active = {PhaseActive}; bins power_down = {PhasePowerDown};
      bins self_refresh = {PhaseSelfRefresh};
    }
    self_refresh_length: coverpoint intervals {bins several_intervals = {[2:$]};}
  endgroup

  covergroup cg_init with function sample(bit ends_open, bit ends_refab, bit update_in_table);
    table_ends_open: coverpoint ends_open {bins seen = {1};}
    table_ends_refab: coverpoint ends_refab {bins seen = {1};}
    update_in_table: coverpoint update_in_table {bins seen = {1};}
  endgroup

  // ECC build, at the ports; the internal points are in eph_cover_bind.sv
  covergroup cg_slverr with function sample(bit with_okay);
    burst_with_slverr: coverpoint with_okay {bins slverr_only = {0}; bins with_okay = {1};}
  endgroup

  covergroup cg_fill with function sample(bit refused);
    fill_refused: coverpoint refused {bins seen = {1};}
  endgroup

  covergroup cg_inject with function sample(bit armed);
    armed: coverpoint armed {bins seen = {1};}
  endgroup

  // urgent read and write on one bank, inferred from the ports
  covergroup cg_mode with function sample(bit urgent_pair);
    urgent_pair_one_bank: coverpoint urgent_pair {bins seen = {1};}
  endgroup

  cg_burst burst_cover = new;
  cg_lookup lookup_cover = new;
  cg_forward forward_cover = new;
  cg_axi_error axi_error_cover = new;
  cg_apb apb_cover = new;
  cg_command command_cover = new;
  cg_pair pair_cover = new;
  cg_refresh refresh_cover = new;
  cg_merge merge_cover = new;
  cg_flags flags_cover = new;
  cg_marker marker_cover = new;
  cg_capture capture_cover = new;
  cg_flush flush_cover = new;
  cg_reset reset_cover = new;
  cg_power power_cover = new;
  cg_init init_cover = new;
  cg_mode mode_cover = new;
  cg_slverr slverr_cover = new;
  cg_fill fill_cover = new;
  cg_inject inject_cover = new;

  longint cycle = 0;

  // AXI bookkeeping, in acceptance order
  bit init_done = 0;
  int serial = 0;
  burst_t aw_queue[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  write_entry_t writes[$];
  read_entry_t reads[$];

  // DFI bookkeeping
  int open_row[NumBanks];
  longint column_cycle[NumBanks];
  longint pre_cycle[NumBanks];
  bit pre_after_column[NumBanks];
  bit round_done[BanksPerGroup];
  longint refresh_cycle = -1_000_000;
  int write_phase = 0;
  logic [LineBits-1:0] write_line;
  logic [LineBytes-1:0] write_mask;

  // power
  power_phase_e power = PhaseActive;
  bit in_self_refresh = 0;
  longint power_cycle = 0;
  work_e work = WorkNone;
  longint sre_cycle = 0;

  // registers and capture
  eph_cap_state_e cap_state = CapIdle;
  bit trigger_seen = 0;
  bit trigger_sampled = 0;
  bit flag_refreshing = 0;
  logic [31:0] commit_lo = '0;
  bit commit_valid = 0;
  logic [11:0] lo_register = '0;
  longint lo_cycle = -100;
  logic [31:0] last_hi[logic [11:0]];
  bit init_playing = 0;

  // streams
  logic [63:0] last_ts[Streams];
  bit ts_valid[Streams];
  longint record_cycle[Streams];
  logic [63:0] last_heartbeat[Streams];
  longint heartbeat_cycle[Streams];
  bit ended[Streams];
  // each flag value is sampled once, to keep long runs fast
  bit [15:0] flag_seen[2] = '{default: '0};
  logic [63:0] waiting[Streams][$];
  longint arrive_cycle = -100;
  bit capturing = 0;

  function automatic int tree_level(input int a, input int b);
    int diff = a ^ b;
    return diff >= 4 ? 2 : diff >= 2 ? 1 : 0;
  endfunction

  // bank id, row and column of a line
  function automatic longint dram_key(input int bank, input int bg, input int row, input int col);
    return (longint'(bank * BankGroups + bg) << (RowBits + ColBits)) |
           (longint'(row & 32'hffff) << ColBits) | longint'(col);
  endfunction

  function automatic longint line_key(input logic [AddrWidth-1:0] byte_addr);
    eph_dram_addr_t d = map_burst(eph_burst_addr_t'(byte_addr >> 6), hash);
    return dram_key(int'(d.bank), int'(d.bg), int'(d.row), int'(d.col));
  endfunction

  function automatic int key_bank(input longint key);
    return int'((key >> (RowBits + ColBits)) & longint'(NumBanks - 1));
  endfunction

  function automatic int key_row(input longint key);
    return int'((key >> ColBits) & ((1 << RowBits) - 1));
  endfunction

  // first matching row of the error table
  function automatic int burst_error(input logic [AddrWidth-1:0] addr, input int len,
                                     input int size, input logic [1:0] kind);
    longint start = longint'(addr) & ~longint'(31);
    if (kind == BurstFixed || kind == 2'd3) return ErrorFixed;
    if (size != 5) return ErrorSize;
    if (kind == BurstWrap && !(len inside {1, 3, 7, 15})) return ErrorWrapLength;
    if (kind == BurstWrap && addr[4:0] != 0) return ErrorWrapAlign;
    if (!init_done) return ErrorInit;
    if (kind == BurstIncr && start + 32 * longint'(len) + 31 > (longint'(1) << AddrWidth) - 1)
      return ErrorDecode;
    return ErrorNone;
  endfunction

  function automatic logic [AddrWidth-1:0] beat_address(input burst_t b, input int beat);
    eph_axi_txn t = new;
    t.addr = b.addr;
    t.len = b.len;
    t.burst = b.burst;
    return t.beat_address(beat);
  endfunction

  // 1 half chunk at the start, 2 at the end, 3 at the wrap point
  function automatic int half_chunk(input burst_t b);
    logic [AddrWidth-1:0] final_beat = beat_address(b, b.len);
    if (b.burst == BurstWrap) return b.addr[5] && b.len > 1 ? 3 : 0;
    if (b.addr[5]) return 1;
    if (!final_beat[5]) return 2;
    return 0;
  endfunction

  function automatic void clear_state();
    aw_queue.delete();
    b_queue.delete();
    r_queue.delete();
    writes.delete();
    reads.delete();
    for (int b = 0; b < NumBanks; b++) begin
      open_row[b] = -1;
      column_cycle[b] = -100;
      pre_cycle[b] = -100;
      pre_after_column[b] = 0;
    end
    foreach (round_done[k]) round_done[k] = 0;
    for (int s = 0; s < Streams; s++) begin
      ts_valid[s] = 0;
      record_cycle[s] = cycle;
      heartbeat_cycle[s] = -1;
      last_heartbeat[s] = '0;
      ended[s] = 0;
      waiting[s].delete();
    end
    init_done = 0;
    write_phase = 0;
    power = PhaseActive;
    in_self_refresh = 0;
    work = WorkNone;
    cap_state = CapIdle;
    trigger_seen = 0;
    capturing = 0;
    commit_valid = 0;
    last_hi.delete();
    init_playing = 0;
  endfunction

  // streams and merge
  task automatic watch_streams();
    logic [63:0] bound[Streams];
    for (int s = 0; s < Streams; s++) begin
      if (stream_heartbeat[s] != last_heartbeat[s]) begin
        if (stream_heartbeat[s] > last_heartbeat[s]) heartbeat_cycle[s] = cycle;
        last_heartbeat[s] = stream_heartbeat[s];
      end
      if (stream_heartbeat[s] == '1) ended[s] = 1;
    end

    for (int s = 0; s < Streams; s++) begin
      eph_record_t rec;
      int tie = -1;
      int silent = -1;
      int gone = -1;
      if (!stream_valid[s]) continue;
      rec = stream_record[s];
      arrive_cycle = cycle;
      for (int other = 0; other < Streams; other++) begin
        if (other == s) continue;
        if (ts_valid[other] && last_ts[other] == rec.ts && tree_level(s, other) > tie)
          tie = tree_level(s, other);
        if (ended[other] && tree_level(s, other) > gone) gone = tree_level(s, other);
        else if (cycle - record_cycle[other] > longint'(SilentCycles) && cycle - heartbeat_cycle[other] < 64 &&
                 tree_level(s, other) > silent)
          silent = tree_level(s, other);
      end
      merge_cover.sample(tie, silent, gone);
      for (int f = 0; f < 16; f++)
        if (!flag_seen[rec.flags[f]][f]) begin
          flag_seen[rec.flags[f]][f] = 1;
          flags_cover.sample(f, rec.flags[f]);
        end
      if (rec.flags[TriggerFlagBit] && capturing) begin
        flag_refreshing = cycle - refresh_cycle <= longint'(timing.trfc) / 4;
      end
      last_ts[s] = rec.ts;
      ts_valid[s] = 1;
      record_cycle[s] = cycle;
      if (capturing && rec.ts != '1 && waiting[s].size() < 64) waiting[s].push_back(rec.ts);
    end

    // a record leaves once every other stream's head or heartbeat has reached it
    for (int s = 0; s < Streams; s++)
      bound[s] = waiting[s].size() > 0 ? waiting[s][0] : last_heartbeat[s];
    for (int pass = 0; pass < 4 * Streams; pass++) begin
      int pick = -1;
      for (int s = 0; s < Streams; s++)
        if (waiting[s].size() > 0 && (pick < 0 || waiting[s][0] < waiting[pick][0])) pick = s;
      if (pick < 0) break;
      begin
        bit free = 1;
        for (int s = 0; s < Streams; s++)
          if (s != pick && bound[s] < waiting[pick][0]) free = 0;
        if (!free) break;
      end
      void'(waiting[pick].pop_front());
      bound[pick] = waiting[pick].size() > 0 ? waiting[pick][0] : last_heartbeat[pick];
    end
  endtask

  // register port
  task automatic watch_apb();
    int slverr_case = 0;
    int refusal = 0;
    int hi_changed = 0;
    if (!(psel && penable && pready)) return;

    if (pslverr) begin
      if (pwrite && paddr == RegCmd) slverr_case = 5;
      else if (pwrite && paddr >= 12'h400 && paddr[3:2] == 0 && pwdata[3:0] inside {CmdRd, CmdWr, CmdRefsb})
        slverr_case = 4;
      else if (pwrite && (paddr inside {[12'h040 : 12'h0a4]} || paddr >= 12'h400)) slverr_case = 3;
      else if (pwrite && (paddr inside {RegId, RegState, RegCmdError} || paddr inside {[12'h100 : 12'h184]}))
        slverr_case = 2;
      else slverr_case = 1;
    end

    if (!pwrite) begin
      case (paddr)
        RegState: begin
          cap_state = eph_cap_state_e'(prdata[2:0]);
          init_done = prdata[3];
          trigger_seen = prdata[10];
        end
        RegCmdError: refusal = int'(prdata[3:0]);
        RegRecordsLo: begin
          if (!trigger_sampled && trigger_seen && cap_state == CapDone) begin
            longint index = longint'(prdata) - 1 - longint'(buffer.post_count);
            longint slots = 2 * longint'(buffer.size);
            trigger_sampled = 1;
            if (index == slots - 1) capture_cover.sample(1, 0);
            else if (index == slots) capture_cover.sample(flag_refreshing ? 3 : 2, 0);
          end
        end
        RegCommitLo: begin
          if (commit_valid && prdata != commit_lo) begin
            logic [31:0] step = prdata - commit_lo;
            if (prdata < commit_lo) step += 32'(longint'(buffer.size) * 64);
            capture_cover.sample(0, int'(step >> 5));
          end
          commit_lo = prdata;
        end
        default: ;
      endcase
      if (paddr inside {RegTrigAddrLo, RegOldestLo, RegCommitLo, RegRecordsLo}) begin
        lo_register = paddr;
        lo_cycle = cycle;
      end
      if (paddr inside {RegTrigAddrHi, RegOldestHi, RegCommitHi, RegRecordsHi} &&
          lo_register == paddr - 4 && cycle - lo_cycle < 16) begin
        if (last_hi.exists(paddr) && last_hi[paddr] != prdata) hi_changed = 1;
        last_hi[paddr] = prdata;
      end
    end

    if (pwrite && paddr == RegCmd && !pslverr) begin
      case (pwdata)
        CmdArm: begin
          bit episode = 0;
          int waiting_total = 0;
          for (int s = 0; s < Streams; s++) begin
            waiting_total += waiting[s].size();
            waiting[s].delete();
            if (eph_tb.cap_model.lanes[s].episode) episode = 1;
          end
          flush_cover.sample(waiting_total > 0, cycle - arrive_cycle < 4, episode);
          cap_state = CapArmed;
          capturing = 1;
          trigger_seen = 0;
          trigger_sampled = 0;
          commit_lo = 32'(longint'(buffer.base) * 64);
          commit_valid = 1;
          note_work(WorkArm);
        end
        CmdDisarm: cap_state = CapStopping;
        CmdRunInit: begin
          init_entry_t entries[$] = eph_tb.init_table;
          bit open = 0;
          foreach (entries[i])
            if (entries[i].cmd == CmdAct) open = 1;
            else if (entries[i].cmd inside {CmdPre, CmdPreab, CmdRefab}) open = 0;
          init_cover.sample(open, entries.size() > 0 && entries[$].cmd == CmdRefab, 0);
          init_playing = 1;
          note_work(WorkRunInit);
        end
        default: ;
      endcase
    end

    if (slverr_case != 0 || refusal != 0 || hi_changed != 0)
      apb_cover.sample(slverr_case, refusal, hi_changed);

    if (Ecc && pwrite && paddr == RegCmd && pwdata == CmdFill && pslverr) fill_cover.sample(1);
    if (Ecc && pwrite && paddr == RegEccInject && pwdata[16] && !pslverr) inject_cover.sample(1);
  endtask

  function automatic void note_work(input work_e kind);
    if (power != PhaseActive) power_cover.sample(power, -1, -1, 0);
    if (power inside {PhasePowerDown, PhaseSelfRefresh, PhaseEntering} && work == WorkNone) work = kind;
  endfunction

  // AXI port
  task automatic watch_axi();
    if (awvalid && awready) begin
      burst_t b;
      b.addr = awaddr;
      b.len = int'(awlen);
      b.burst = awburst;
      b.error = burst_error(awaddr, int'(awlen), int'(awsize), awburst);
      b.beat = 0;
      b.half[0] = 0;
      b.half[1] = 0;
      b.serial = serial;
      serial = serial + 1;
      if (b.error == ErrorNone) burst_cover.sample(1, b.burst, b.len, half_chunk(b));
      aw_queue.push_back(b);
      b_queue.push_back(b);
      note_work(WorkHost);
    end

    // chunks enter the write queue as their beats arrive
    if (wvalid && wready && aw_queue.size() > 0) begin
      burst_t b = aw_queue[0];
      logic [AddrWidth-1:0] here = beat_address(b, b.beat);
      bit last_of_chunk;
      b.half[here[5]] = &wstrb;
      last_of_chunk = b.beat == b.len || (beat_address(b, b.beat + 1) >> 6) != (here >> 6);
      if (last_of_chunk) begin
        if (b.error == ErrorNone) begin
          write_entry_t w;
          w.key = line_key(here);
          w.full = b.half[0] && b.half[1];
          w.serial = b.serial;
          w.cycle = cycle;
          w.readers = 0;
          w.issued = 0;
          writes.push_back(w);
        end
        b.half[0] = 0;
        b.half[1] = 0;
      end
      if (b.beat == b.len) void'(aw_queue.pop_front());
      else begin
        b.beat = b.beat + 1;
        aw_queue[0] = b;
      end
    end

    if (bvalid && bready && b_queue.size() > 0) begin
      burst_t b = b_queue.pop_front();
      if (bresp != RespOkay) axi_error_cover.sample(1, b.error);
    end

    if (arvalid && arready) begin
      burst_t b;
      b.addr = araddr;
      b.len = int'(arlen);
      b.burst = arburst;
      b.error = burst_error(araddr, int'(arlen), int'(arsize), arburst);
      b.serial = serial;
      b.slverr_beats = 0;
      b.okay_beats = 0;
      serial = serial + 1;
      r_queue.push_back(b);
      note_work(WorkHost);
      if (b.error == ErrorNone) begin
        burst_cover.sample(0, b.burst, b.len, half_chunk(b));
        for (int beat = 0; beat <= b.len; beat++) begin
          logic [AddrWidth-1:0] here = beat_address(b, beat);
          read_entry_t r;
          int match = -1;
          lookup_e outcome = LookupNone;
          if (beat > 0 && (beat_address(b, beat - 1) >> 6) == (here >> 6)) continue;
          r.key = line_key(here);
          r.serial = b.serial;
          r.cycle = cycle;
          r.write_serial = -1;
          r.forwarded = 0;
          r.issued = 0;
          foreach (writes[i]) if (writes[i].key == r.key && !writes[i].issued) match = i;
          if (match >= 0 && writes[match].full) begin
            outcome = LookupForward;
            r.forwarded = 1;
            writes[match].readers++;
            forward_cover.sample(writes[match].readers, 0, 0, 0);
          end else if (match >= 0) begin
            outcome = LookupBlocked;
            r.write_serial = writes[match].serial;
          end
          lookup_cover.sample(outcome);
          reads.push_back(r);
        end
      end
    end

    if (rvalid && rready && r_queue.size() > 0) begin
      if (rresp == RespOkay) r_queue[0].okay_beats++;
      else r_queue[0].slverr_beats++;
    end

    if (rvalid && rready && rlast && r_queue.size() > 0) begin
      burst_t b = r_queue.pop_front();
      if (rresp != RespOkay) axi_error_cover.sample(0, b.error);
      if (Ecc && b.error == ErrorNone && b.slverr_beats > 0) slverr_cover.sample(b.okay_beats > 0);
      for (int i = reads.size() - 1; i >= 0; i--) if (reads[i].serial == b.serial) reads.delete(i);
    end
  endtask

  // DFI command slots in order
  task automatic watch_dfi();
    eph_cmd_e column = CmdNop;
    eph_cmd_e row = CmdNop;
    for (int p = 0; p < DfiPhases; p++) begin
      eph_cmd_e cmd = eph_cmd_e'(dfi_cmd[p]);
      int id = int'(eph_bank_id(dfi_bg[p], dfi_bank[p]));
      if (cmd == CmdNop) continue;
      command_cover.sample(cmd, p, int'(dfi_bg[p]));
      case (cmd)
        CmdAct: begin
          open_row[id] = int'(dfi_addr[p][15:0]);
          row = cmd;
          if (power == PhaseClosing) power = PhaseActive;
        end
        CmdPre: begin
          pre_cycle[id] = cycle;
          pre_after_column[id] = cycle - column_cycle[id] <= 8;
          open_row[id] = -1;
          row = cmd;
        end
        CmdPreab: begin
          for (int b = 0; b < NumBanks; b++) open_row[b] = -1;
          if (power == PhaseActive) begin
            power = PhaseClosing;
            power_cycle = cycle;
          end
        end
        CmdRd, CmdWr: begin
          column = cmd;
          column_cycle[id] = cycle;
          watch_column(cmd, dram_key(int'(dfi_bank[p]), int'(dfi_bg[p]), open_row[id],
                                     int'(dfi_addr[p][9:4])));
        end
        CmdRefab, CmdRefsb: watch_refresh(cmd, int'(dfi_bank[p]));
        CmdPde, CmdSre: begin
          power = PhaseEntering;
          in_self_refresh = cmd == CmdSre;
          power_cycle = cycle;
          work = WorkNone;
          if (cmd == CmdSre) sre_cycle = cycle;
        end
        CmdPdx, CmdSrx: begin
          power_cover.sample(-1, (cmd == CmdSrx ? 4 : 0) + int'(work), -1,
                             cmd == CmdSrx ? int'((cycle - sre_cycle) * 4 / longint'(timing.trefi)) : 0);
          power = PhaseExiting;
          power_cycle = cycle;
        end
        default: ;
      endcase
    end
    if (column != CmdNop && row != CmdNop) pair_cover.sample(column, row);

    // power phase
    case (power)
      PhaseClosing: if (cycle - power_cycle > 64) power = PhaseActive;
      PhaseEntering: if (cycle - power_cycle >= 4) power = in_self_refresh ? PhaseSelfRefresh : PhasePowerDown;
      PhaseExiting:
        if (cycle - power_cycle > (in_self_refresh ? longint'(timing.txs) : longint'(timing.txp)) / 4)
          power = PhaseActive;
      default: ;
    endcase
  endtask

  task automatic watch_column(input eph_cmd_e cmd, input longint key);
    if (cmd == CmdWr) begin
      foreach (writes[i]) begin
        if (writes[i].key != key || writes[i].issued) continue;
        writes[i].issued = 1;
        foreach (reads[j])
          if (reads[j].key == key && cycle - reads[j].cycle <= 4)
            forward_cover.sample(0, writes[i].full, !writes[i].full, 0);
        break;
      end
      for (int i = writes.size() - 1; i >= 0; i--) if (writes[i].issued) writes.delete(i);
    end else begin
      foreach (reads[i]) begin
        if (reads[i].key != key || reads[i].issued || reads[i].forwarded) continue;
        reads[i].issued = 1;
        if (reads[i].write_serial >= 0) begin
          bit still_waiting = 0;
          foreach (writes[j]) if (writes[j].serial == reads[i].write_serial && writes[j].key == key) still_waiting = 1;
          if (!still_waiting) forward_cover.sample(0, 0, 0, 1);
        end
        break;
      end
    end
  endtask

  task automatic watch_refresh(input eph_cmd_e cmd, input int index);
    int debt = 0;
    int debt_class;
    int round = 0;
    int held = 0;
    if (cmd == CmdRefsb) debt = eph_tb.u_phy.u_device.debt[index];
    else foreach (round_done[k]) if (eph_tb.u_phy.u_device.debt[k] > debt) debt = eph_tb.u_phy.u_device.debt[k];
    debt_class = debt <= 0 ? 0 : debt >= int'(policy.refresh_limit) ? 2 : 1;

    if (cmd == CmdRefsb) begin
      int done = 0;
      foreach (round_done[k]) done += int'(round_done[k]);
      round = done == 0 ? 1 : done == BanksPerGroup - 1 ? 3 : 2;
      round_done[index] = 1;
      if (done == BanksPerGroup - 1) foreach (round_done[k]) round_done[k] = 0;
      for (int bg = 0; bg < BankGroups; bg++) begin
        int id = int'(eph_bank_id(BankGroupBits'(bg), BankIndexBits'(index)));
        if (cycle - pre_cycle[id] <= (longint'(timing.trp) + 7) / 4 + 2 && pre_after_column[id])
          held = 1;
      end
    end else begin
      bit open_round = 0;
      foreach (round_done[k]) if (round_done[k]) open_round = 1;
      if (!open_round) round = 4;
    end
    refresh_cover.sample(debt_class, round, held);
    refresh_cycle = cycle;
  endtask

  // data bits of a phase, the check bits dropped on the ECC build
  function automatic logic [63:0] phase_data(input logic [PhaseBits-1:0] phase);
    if (!Ecc) return 64'(phase);
    return {phase[EccBeatBits+:32], phase[31:0]};
  endfunction

  // write data phases, for loss markers in capture bursts
  task automatic watch_write_data();
    for (int p = 0; p < DfiPhases; p++) begin
      if (!dfi_wrdata_en[p]) continue;
      write_line[64*write_phase+:64] = phase_data(dfi_wrdata[p]);
      write_mask[8*write_phase+:8] = dfi_wrdata_mask[p];
      write_phase++;
      if (write_phase == BurstPhases) begin
        for (int half = 0; half < 2; half++) begin
          eph_record_t rec = write_line[256*half+:256];
          if (write_mask[32*half+:32] == '0 && rec.source == LossMarkerSource)
            marker_cover.sample(rec.flags[TriggerFlagBit]);
        end
        write_phase = 0;
      end
    end
  endtask

  // mode points sampled outside a column command
  task automatic watch_mode();
    if (cycle % 4 != 0) return;
    foreach (reads[i]) begin
      if (reads[i].issued || reads[i].forwarded || cycle - reads[i].cycle < longint'(policy.age_cap))
        continue;
      foreach (writes[j])
        if (!writes[j].issued && cycle - writes[j].cycle >= longint'(policy.age_cap) &&
            key_bank(writes[j].key) == key_bank(reads[i].key) &&
            key_row(writes[j].key) != key_row(reads[i].key)) begin
          mode_cover.sample(1);
          return;
        end
    end
  endtask

  logic phyupd_before = 0;
  bit reset_before = 1;

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (reset_before) reset_cover.sample(cap_state, power);
      reset_before = 0;
      clear_state();
    end else begin
      reset_before = 1;
      watch_streams();
      watch_apb();
      watch_axi();
      watch_dfi();
      watch_write_data();
      watch_mode();

      if (dfi_phyupd_req && !phyupd_before) begin
        power_cover.sample(-1, -1, power, 0);
        if (init_playing) init_cover.sample(0, 0, 1);
      end
      phyupd_before = dfi_phyupd_req;
      if (init_playing && eph_tb.u_phy.u_device.init_index >= eph_tb.u_phy.u_device.init_table.size())
        init_playing = 0;
    end
  end

endmodule
