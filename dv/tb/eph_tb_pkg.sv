package eph_tb_pkg;
  import eph_pkg::*;

  localparam logic [1:0] BurstFixed = 2'd0;
  localparam logic [1:0] BurstIncr = 2'd1;
  localparam logic [1:0] BurstWrap = 2'd2;
  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlverr = 2'd2;
  localparam logic [1:0] RespDecerr = 2'd3;

  // cycles in which the top-level merger drained with every stream ended
  int unsigned merger_drain_cycles = 0;

  // the merger's current stall and the fullest stream FIFO since a test cleared it
  int merger_stall_run = 0;
  int lane_fill_max = 0;

  typedef struct {
    longint t;
    eph_cmd_e cmd;
    int bg;
    int bank;
    int row;
    int col;
    logic [DfiAddrWidth-1:0] addr;
    bit from_table;
  } cmd_log_t;

  typedef struct {
    eph_cmd_e cmd;
    logic [BankGroupBits-1:0] bg;
    logic [BankIndexBits-1:0] bank;
    logic [DfiAddrWidth-1:0] addr;
    int wait_clocks;
  } init_entry_t;

  class eph_axi_txn;
    bit write;
    int id;
    logic [AddrWidth-1:0] addr;
    int len;
    int size = 5;
    logic [1:0] burst = BurstIncr;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    logic [1:0] resp[$];
    logic [1:0] bresp;
    longint queued_cycle = -1;
    longint accept_cycle = -1;
    longint first_data_cycle = -1;
    longint done_cycle = -1;
    bit done = 0;
    bit aborted = 0;
    int serial;

    // byte address of beat i, INCR or WRAP of full-width beats
    function automatic logic [AddrWidth-1:0] beat_address(input int beat);
      int unsigned bytes = 1 << size;
      logic [AddrWidth-1:0] start = addr & ~(AddrWidth'(bytes) - 1);
      logic [AddrWidth-1:0] total;
      logic [AddrWidth-1:0] lower;
      if (burst != BurstWrap) return start + AddrWidth'(beat * bytes);
      total = AddrWidth'((len + 1) * bytes);
      lower = addr & ~(total - 1);
      return lower + ((start - lower + AddrWidth'(beat * bytes)) & (total - 1));
    endfunction
  endclass

  // map of a 64-byte burst address to DRAM coordinates
  function automatic eph_dram_addr_t map_burst(input eph_burst_addr_t b, input eph_hash_t hash);
    /* verilator no_inline_task */
    eph_dram_addr_t d;
    d.bg = b[2:0];
    d.col = b[8:3];
    d.bank = b[10:9];
    d.row = b[26:11];
    d.bg[0] ^= ^(d.row & hash.bg0);
    d.bg[1] ^= ^(d.row & hash.bg1);
    d.bg[2] ^= ^(d.row & hash.bg2);
    d.bank[0] ^= ^(d.row & hash.ba0);
    d.bank[1] ^= ^(d.row & hash.ba1);
    return d;
  endfunction

  // inverse of map_burst, for tests that aim at a bank
  function automatic eph_burst_addr_t burst_of(input int bg, input int bank, input int row,
                                               input int col, input eph_hash_t hash);
    logic [2:0] g = 3'(bg);
    logic [1:0] k = 2'(bank);
    logic [15:0] r = 16'(row);
    g[0] ^= ^(r & hash.bg0);
    g[1] ^= ^(r & hash.bg1);
    g[2] ^= ^(r & hash.bg2);
    k[0] ^= ^(r & hash.ba0);
    k[1] ^= ^(r & hash.ba1);
    return {r, k, 6'(col), g};
  endfunction

  function automatic eph_policy_t default_policy();
    eph_policy_t p;
    p.age_cap = 12'd1000;
    p.capture_age_cap = 12'd192;
    p.wm_high = 7'd64;
    p.wm_low = 7'd40;
    p.batch_count = 6'd20;
    p.batch_time = 16'd320;
    p.batch_min = 6'd20;
    p.read_headroom = 7'd13;
    p.refresh_limit = 4'd4;
    p.refsb_enable = 1'b1;
    p.idle_pd = 16'd1000;
    p.idle_sr = 16'd20000;
    p.phyupd_limit = 12'd1796;
    p.ctrlupd_interval = 16'd0;
    return p;
  endfunction

endpackage
