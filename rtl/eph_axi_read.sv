module eph_axi_read
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    parameter type rq_req_t = eph_rq_req_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AR and R
    input logic arvalid,
    output logic arready,
    input logic [CFG.axi_id_width-1:0] arid,
    input logic [AddrWidth-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    output logic rvalid,
    input logic rready,
    output logic [CFG.axi_id_width-1:0] rid,
    output logic [AxiDataWidth-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,

    // read queue and return buffer
    output logic rq_valid,
    output rq_req_t rq_req,
    input logic rq_ready,
    input logic ret_fill_valid,
    input logic [$clog2(CFG.ret_depth)-1:0] ret_fill_slot,
    output logic ret_read_en,
    output logic [$clog2(CFG.ret_depth)-1:0] ret_read_slot,
    input logic [LineBits-1:0] ret_read_data,
    input logic [1:0] ret_read_error,

    output logic latency_valid,
    output logic [15:0] latency_cycles
);

  localparam int IdWidth = CFG.axi_id_width;
  localparam int MaxReads = CFG.axi_max_reads;
  localparam int DescWidth = $clog2(MaxReads);
  localparam int Slots = CFG.ret_depth;
  localparam int SlotWidth = $clog2(Slots);
  localparam int BeatWidth = AddrWidth - 5;
  localparam int TimeWidth = 32;
  localparam int RDepth = 3;
  localparam bit Ecc = CFG.ecc != 0;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef logic [DescWidth:0] desc_ptr_t;
  typedef logic [BeatWidth-1:0] beat_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
    logic first;
    logic [TimeWidth-1:0] accept_time;
  } r_beat_t;

  // accepted bursts, read by the splitter and then by the R sequencer
  logic [IdWidth-1:0] desc_id[MaxReads];
  beat_t desc_beat[MaxReads];
  logic [7:0] desc_len[MaxReads];
  logic desc_wrap[MaxReads];
  logic desc_error[MaxReads];
  logic [1:0] desc_resp[MaxReads];
  logic [TimeWidth-1:0] desc_time[MaxReads];

  desc_ptr_t accept_ptr;
  desc_ptr_t split_ptr;
  desc_ptr_t seq_ptr;
  logic [DescWidth:0] outstanding;
  logic [TimeWidth-1:0] now;

  logic ar_error;
  logic [1:0] ar_resp;
  logic ar_take;

  // splitter
  logic split_started;
  beat_t split_beat;
  logic [7:0] split_left;
  logic split_has;
  logic [DescWidth-1:0] split_index;
  beat_t split_cur_beat;
  logic [7:0] split_cur_left;
  logic split_two;
  logic split_last;
  beat_t split_sum;
  beat_t split_mask;
  logic split_room;
  logic chunk_go;
  logic skip_go;

  // return slot ring
  logic [SlotWidth-1:0] alloc_ptr;
  logic [SlotWidth-1:0] head_slot;
  logic [SlotWidth:0] slots_used;
  logic [Slots-1:0] slot_filled;
  logic slot_free;

  // R sequencer
  logic seq_started;
  logic [7:0] seq_left;
  logic seq_half;
  logic [DescWidth-1:0] seq_index;
  logic seq_has;
  logic seq_error;
  logic [7:0] seq_cur_left;
  logic seq_cur_half;
  logic seq_beat_last;
  logic seq_chunk_end;
  logic seq_ready;
  logic credit;
  logic beat_go;

  // return data stage
  logic data_valid;
  logic data_half;
  logic data_error;
  logic [IdWidth-1:0] data_id;
  logic [1:0] data_resp;
  logic data_last;
  logic data_first;
  logic [TimeWidth-1:0] data_time;
  r_beat_t push_beat;
  r_beat_t head_beat;
  logic r_empty;
  logic r_full;
  logic [$clog2(RDepth+1)-1:0] r_count;
  logic r_pop;

  logic latency_pending;
  logic [TimeWidth-1:0] latency_diff;
  logic [TimeWidth-1:0] first_diff;
  logic [TimeWidth-1:0] burst_diff;
  logic burst_clean;
  logic beat_clean;
  logic burst_counted;

  eph_axi_decode u_decode (
      .init_done(init_done),
      .addr(araddr),
      .len(arlen),
      .size(arsize),
      .burst(arburst),
      .error(ar_error),
      .resp(ar_resp)
  );

  // AR acceptance; no channel accepts while reset is applied
  assign arready = rst_n && (outstanding != (DescWidth + 1)'(MaxReads));
  assign ar_take = arvalid && arready;

  always_ff @(posedge clk) begin
    if (ar_take) begin
      desc_id[accept_ptr[DescWidth-1:0]] <= arid;
      desc_beat[accept_ptr[DescWidth-1:0]] <= araddr[AddrWidth-1:5];
      desc_len[accept_ptr[DescWidth-1:0]] <= arlen;
      desc_wrap[accept_ptr[DescWidth-1:0]] <= (arburst == 2'b10);
      desc_error[accept_ptr[DescWidth-1:0]] <= ar_error;
      desc_resp[accept_ptr[DescWidth-1:0]] <= ar_resp;
      desc_time[accept_ptr[DescWidth-1:0]] <= now;
    end
  end

  // chunk splitter
  assign split_has = (split_ptr != accept_ptr);
  assign split_index = split_ptr[DescWidth-1:0];
  assign split_cur_beat = split_started ? split_beat : desc_beat[split_index];
  assign split_cur_left = split_started ? split_left : desc_len[split_index];
  assign split_two = !split_cur_beat[0] && (split_cur_left != '0);
  assign split_last = split_two ? (split_cur_left == 8'd1) : (split_cur_left == '0);
  assign split_sum = split_cur_beat + (split_two ? BeatWidth'(2) : BeatWidth'(1));
  assign split_mask = desc_wrap[split_index] ? BeatWidth'(desc_len[split_index]) : '1;

  assign slot_free = (slots_used != (SlotWidth + 1)'(Slots));
  assign split_room = !rq_valid || rq_ready;
  assign chunk_go = split_has && !desc_error[split_index] && slot_free && split_room;
  assign skip_go = split_has && desc_error[split_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_ptr <= '0;
      split_ptr <= '0;
      split_started <= 1'b0;
      split_beat <= '0;
      split_left <= '0;
      rq_valid <= 1'b0;
      rq_req <= '0;
      alloc_ptr <= '0;
    end else begin
      if (ar_take) begin
        accept_ptr <= accept_ptr + 1'b1;
      end
      if (rq_valid && rq_ready) begin
        rq_valid <= 1'b0;
      end
      if (chunk_go) begin
        rq_valid <= 1'b1;
        rq_req.addr <= split_cur_beat[BeatWidth-1:1];
        rq_req.slot <= alloc_ptr;
        alloc_ptr <= alloc_ptr + 1'b1;
        split_beat <= (split_cur_beat & ~split_mask) | (split_sum & split_mask);
        split_left <= split_cur_left - (split_two ? 8'd2 : 8'd1);
        split_started <= !split_last;
        if (split_last) begin
          split_ptr <= split_ptr + 1'b1;
        end
      end else if (skip_go) begin
        split_ptr <= split_ptr + 1'b1;
      end
    end
  end

  // R sequencer, one beat per cycle in AR order
  // Bursts with errors wait until the splitter has passed them, so the descriptor they
  // occupy is never reused under the splitter.
  assign seq_index = seq_ptr[DescWidth-1:0];
  assign seq_has = (seq_ptr != accept_ptr);
  assign seq_error = desc_error[seq_index];
  assign seq_cur_left = seq_started ? seq_left : desc_len[seq_index];
  assign seq_cur_half = seq_started ? seq_half : desc_beat[seq_index][0];
  assign seq_beat_last = (seq_cur_left == '0);
  assign seq_chunk_end = seq_cur_half || seq_beat_last;
  assign seq_ready = seq_error ? (seq_ptr != split_ptr) :
      ((slots_used != '0) && slot_filled[head_slot]);
  assign credit = (3'(r_count) + 3'(data_valid)) < 3'(RDepth);
  assign beat_go = seq_has && seq_ready && credit;

  assign ret_read_en = beat_go && !seq_error;
  assign ret_read_slot = head_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ptr <= '0;
      seq_started <= 1'b0;
      seq_left <= '0;
      seq_half <= 1'b0;
      head_slot <= '0;
    end else if (beat_go) begin
      seq_left <= seq_cur_left - 1'b1;
      seq_half <= !seq_cur_half;
      seq_started <= !seq_beat_last;
      if (seq_beat_last) begin
        seq_ptr <= seq_ptr + 1'b1;
      end
      if (!seq_error && seq_chunk_end) begin
        head_slot <= head_slot + 1'b1;
      end
    end
  end

  // slot occupancy and fill state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used  <= '0;
      slot_filled <= '0;
    end else begin
      slots_used <= slots_used + (SlotWidth + 1)'(chunk_go) -
          (SlotWidth + 1)'(ret_read_en && seq_chunk_end);
      for (int slot = 0; slot < Slots; slot++) begin
        if (ret_fill_valid && ret_fill_slot == SlotWidth'(slot)) begin
          slot_filled[slot] <= 1'b1;
        end
        if (ret_read_en && seq_chunk_end && head_slot == SlotWidth'(slot)) begin
          slot_filled[slot] <= 1'b0;
        end
      end
    end
  end

  // return data, one cycle behind the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
      data_half <= 1'b0;
      data_error <= 1'b0;
      data_id <= '0;
      data_resp <= '0;
      data_last <= 1'b0;
      data_first <= 1'b0;
      data_time <= '0;
    end else begin
      data_valid <= beat_go;
      if (beat_go) begin
        data_half <= seq_cur_half;
        data_error <= seq_error;
        data_id <= desc_id[seq_index];
        data_resp <= desc_resp[seq_index];
        data_last <= seq_beat_last;
        data_first <= !seq_started && !seq_error;
        data_time <= desc_time[seq_index];
      end
    end
  end

  // a line half with an uncorrectable codeword answers SLVERR with its data as read
  always_comb begin
    push_beat.id = data_id;
    push_beat.resp = (Ecc && !data_error && ret_read_error[data_half]) ? RespSlverr : data_resp;
    push_beat.last = data_last;
    push_beat.first = data_first;
    push_beat.accept_time = data_time;
    if (data_error) begin
      push_beat.data = '0;
    end else if (data_half) begin
      push_beat.data = ret_read_data[LineBits-1:AxiDataWidth];
    end else begin
      push_beat.data = ret_read_data[AxiDataWidth-1:0];
    end
  end

  eph_fifo #(
      .data_t(r_beat_t),
      .Depth (RDepth)
  ) u_r_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(data_valid),
      .push_data(push_beat),
      .full(r_full),
      .pop(r_pop),
      .pop_data(head_beat),
      .empty(r_empty),
      .count(r_count)
  );

  assign rvalid = !r_empty;
  assign rid = head_beat.id;
  assign rdata = head_beat.data;
  assign rresp = head_beat.resp;
  assign rlast = head_beat.last;
  assign r_pop = rvalid && rready;

  // On the ECC build a later beat can still answer SLVERR, so the first beat's latency is kept
  // and counted at the last beat of a burst answered OKAY throughout.
  assign first_diff = now - head_beat.accept_time;
  assign beat_clean = (head_beat.resp == RespOkay);
  assign burst_counted = head_beat.first ? beat_clean : (burst_clean && beat_clean);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_clean <= 1'b0;
      burst_diff  <= '0;
    end else if (Ecc && r_pop) begin
      burst_clean <= burst_counted && !head_beat.last;
      if (head_beat.first) begin
        burst_diff <= first_diff;
      end
    end
  end

  // outstanding bursts and latency to the first beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      now <= '0;
      latency_pending <= 1'b0;
      latency_diff <= '0;
      latency_valid <= 1'b0;
      latency_cycles <= '0;
    end else begin
      outstanding <= outstanding + (DescWidth + 1)'(ar_take) -
          (DescWidth + 1)'(r_pop && head_beat.last);
      now <= now + 1'b1;
      if (Ecc) begin
        latency_pending <= r_pop && head_beat.last && burst_counted;
        latency_diff <= head_beat.first ? first_diff : burst_diff;
      end else begin
        latency_pending <= r_pop && head_beat.first;
        latency_diff <= first_diff;
      end
      latency_valid <= latency_pending;
      if (latency_pending) begin
        latency_cycles <= (latency_diff[TimeWidth-1:16] != '0) ? 16'hffff : latency_diff[15:0];
      end
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  eph_axi_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (rvalid && !rready) |=> rvalid);
  eph_axi_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (rvalid && !rready) |=> $stable(
      {rid, rdata, rresp, rlast}
  ));
  eph_axi_rq_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (rq_valid && !rq_ready) |=> rq_valid);
  eph_axi_rq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (rq_valid && !rq_ready) |=> $stable(rq_req));
  eph_axi_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) outstanding <= (DescWidth + 1)'(MaxReads));
  eph_axi_read_desc_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (desc_ptr_t'(split_ptr - seq_ptr) <= desc_ptr_t'(accept_ptr - seq_ptr)) &&
      (desc_ptr_t'(accept_ptr - seq_ptr) <= outstanding));
  eph_axi_ring_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slots_used <= (SlotWidth + 1)'(Slots));
  eph_axi_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slots_used == (SlotWidth + 1)'(SlotWidth'(alloc_ptr - head_slot)) ||
      (slots_used == (SlotWidth + 1)'(Slots) && alloc_ptr == head_slot));
  eph_axi_fill_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ret_fill_valid |-> (SlotWidth'(ret_fill_slot - head_slot) < slots_used[SlotWidth-1:0] ||
                          slots_used == (SlotWidth + 1)'(Slots)) && !slot_filled[ret_fill_slot]);
  if (!Ecc) begin : g_no_read_error
    eph_axi_error_only_ecc :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ret_read_error == '0);
  end
  eph_axi_r_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) data_valid |-> !r_full);
`endif

endmodule
