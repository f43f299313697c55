module eph_axi_bfm
  import eph_pkg::*;
  import eph_tb_pkg::*;
#(
    parameter int IdWidth = 4,
    parameter int MaxReads = 32,
    parameter int MaxWrites = 16
) (
    input logic clk,
    input logic rst_n,

    output logic awvalid,
    input  logic awready,
    output logic [IdWidth-1:0] awid,
    output logic [AddrWidth-1:0] awaddr,
    output logic [7:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic wvalid,
    input  logic wready,
    output logic [AxiDataWidth-1:0] wdata,
    output logic [AxiStrbWidth-1:0] wstrb,
    output logic wlast,
    input  logic bvalid,
    output logic bready,
    input  logic [IdWidth-1:0] bid,
    input  logic [1:0] bresp,
    output logic arvalid,
    input  logic arready,
    output logic [IdWidth-1:0] arid,
    output logic [AddrWidth-1:0] araddr,
    output logic [7:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    input  logic rvalid,
    output logic rready,
    input  logic [IdWidth-1:0] rid,
    input  logic [AxiDataWidth-1:0] rdata,
    input  logic [1:0] rresp,
    input  logic rlast
);

  // handshake pacing, in cycles and per 1024
  int valid_delay_max = 0;
  int rready_rate = 1024;
  int bready_rate = 1024;
  bit check_global_order = 1;

  int unsigned errors = 0;
  longint cycle = 0;
  int serial = 0;
  int reads_outstanding = 0;
  int writes_outstanding = 0;
  int reset_epoch = 0;

  eph_axi_txn ar_queue[$];
  eph_axi_txn aw_queue[$];
  eph_axi_txn w_queue[$];
  eph_axi_txn reads[$];
  eph_axi_txn writes[$];
  mailbox #(eph_axi_txn) completed = new();
  bit publish = 0;
  event txn_done;

  initial begin
    awvalid = 1'b0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
    rready = 1'b0;
  end

  function automatic void flag(input string what);
    errors++;
    $error("axi: cycle %0d: %s", cycle, what);
  endfunction

  function automatic void finish_txn(input eph_axi_txn t);
    t.done = 1;
    t.done_cycle = cycle;
    if (publish) void'(completed.try_put(t));
    ->txn_done;
  endfunction

  function automatic eph_axi_txn new_read(input int id, input logic [AddrWidth-1:0] addr,
                                          input int len, input logic [1:0] burst = BurstIncr,
                                          input int size = 5);
    eph_axi_txn t = new();
    t.write = 0;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.burst = burst;
    t.size = size;
    return t;
  endfunction

  // queue without waiting; the transaction's done bit tells completion
  function automatic void start_read(input eph_axi_txn t);
    t.write = 0;
    t.serial = serial++;
    t.queued_cycle = cycle;
    ar_queue.push_back(t);
  endfunction

  function automatic void start_write(input eph_axi_txn t);
    t.write = 1;
    t.serial = serial++;
    t.queued_cycle = cycle;
    while (t.strb.size() < t.data.size()) t.strb.push_back('1);
    aw_queue.push_back(t);
  endfunction

  task automatic read(input int id, input logic [AddrWidth-1:0] addr, input int len,
                      input logic [1:0] burst, output eph_axi_txn t);
    t = new_read(id, addr, len, burst);
    start_read(t);
    wait (t.done);
  endtask

  task automatic write(input int id, input logic [AddrWidth-1:0] addr, input int len,
                       input logic [1:0] burst, input logic [AxiDataWidth-1:0] data[$],
                       input logic [AxiStrbWidth-1:0] strb[$], output eph_axi_txn t);
    t = new_read(id, addr, len, burst);
    t.data = data;
    t.strb = strb;
    start_write(t);
    wait (t.done);
  endtask

  task automatic wait_idle();
    while (ar_queue.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0 ||
           reads.size() != 0 || writes.size() != 0)
      @(posedge clk);
  endtask

  // random valid delay; returns 1 ps after an edge
  task automatic pace();
    int delay = valid_delay_max > 0 ? $urandom_range(valid_delay_max) : 0;
    if (delay > 0) begin
      repeat (delay) @(posedge clk);
      #1;
    end
  endtask

  // AR channel
  initial begin
    forever begin
      eph_axi_txn t;
      @(posedge clk);
      #1;
      while (ar_queue.size() > 0 && reads_outstanding < MaxReads) begin
        t = ar_queue.pop_front();
        reads_outstanding++;
        pace();
        arvalid = 1'b1;
        arid = IdWidth'(t.id);
        araddr = t.addr;
        arlen = 8'(t.len);
        arsize = 3'(t.size);
        arburst = t.burst;
        do @(posedge clk); while (!(arready && rst_n));
        t.accept_cycle = cycle;
        reads.push_back(t);
        #1;
        arvalid = 1'b0;
      end
    end
  end

  // AW channel
  initial begin
    forever begin
      eph_axi_txn t;
      @(posedge clk);
      #1;
      while (aw_queue.size() > 0 && writes_outstanding < MaxWrites) begin
        t = aw_queue.pop_front();
        writes_outstanding++;
        pace();
        awvalid = 1'b1;
        awid = IdWidth'(t.id);
        awaddr = t.addr;
        awlen = 8'(t.len);
        awsize = 3'(t.size);
        awburst = t.burst;
        do @(posedge clk); while (!(awready && rst_n));
        t.accept_cycle = cycle;
        writes.push_back(t);
        w_queue.push_back(t);
        #1;
        awvalid = 1'b0;
      end
    end
  end

  // W channel, beats follow their AW
  initial begin
    forever begin
      @(posedge clk);
      #1;
      while (w_queue.size() > 0) begin
        automatic eph_axi_txn t = w_queue.pop_front();
        automatic int epoch = reset_epoch;
        for (int beat = 0; beat <= t.len; beat++) begin
          pace();
          if (epoch != reset_epoch) break;
          wvalid = 1'b1;
          wdata = beat < t.data.size() ? t.data[beat] : '0;
          wstrb = beat < t.strb.size() ? t.strb[beat] : '1;
          wlast = (beat == t.len);
          do @(posedge clk); while (!(wready && rst_n) && epoch == reset_epoch);
          #1;
          wvalid = 1'b0;
          wlast = 1'b0;
        end
      end
    end
  end

  // R and B channels, and reset
  always @(posedge clk) begin
    if (!rst_n) begin
      // the edge at time 0 comes from the random start, before reset has acted
      if ($time > 0 && ((arvalid && arready) || (awvalid && awready) || (wvalid && wready)))
        flag("address or write channel accepted a transfer while reset is applied");
      if ($time > 0 && (rvalid || bvalid)) flag("rvalid or bvalid while reset is applied");
      foreach (reads[i]) begin
        reads[i].aborted = 1;
        finish_txn(reads[i]);
      end
      foreach (writes[i]) begin
        writes[i].aborted = 1;
        finish_txn(writes[i]);
      end
      reads_outstanding -= reads.size();
      writes_outstanding -= writes.size();
      reads.delete();
      writes.delete();
      w_queue.delete();
      reset_epoch++;
    end else begin
      if (rvalid && rready) begin
        automatic int index = -1;
        foreach (reads[i])
          if (index < 0 && reads[i].id == int'(rid)) index = i;
        if (index < 0) flag($sformatf("R beat for ID %0d with no read outstanding", rid));
        else begin
          automatic eph_axi_txn t = reads[index];
          if (check_global_order && index != 0)
            flag($sformatf("R for ID %0d (read %0d) ahead of an older read of ID %0d", rid,
                           t.serial, reads[0].id));
          if (t.first_data_cycle < 0) t.first_data_cycle = cycle;
          t.data.push_back(rdata);
          t.resp.push_back(rresp);
          if (rlast != (t.data.size() == t.len + 1))
            flag($sformatf("rlast %0b on beat %0d of a %0d-beat read", rlast, t.data.size() - 1,
                           t.len + 1));
          if (rlast) begin
            reads.delete(index);
            reads_outstanding--;
            finish_txn(t);
          end
        end
      end
      if (bvalid && bready) begin
        automatic int index = -1;
        foreach (writes[i])
          if (index < 0 && writes[i].id == int'(bid)) index = i;
        if (index < 0) flag($sformatf("B for ID %0d with no write outstanding", bid));
        else begin
          automatic eph_axi_txn t = writes[index];
          if (check_global_order && index != 0)
            flag($sformatf("B for ID %0d ahead of an older write of ID %0d", bid, writes[0].id));
          t.bresp = bresp;
          writes.delete(index);
          writes_outstanding--;
          finish_txn(t);
        end
      end
    end
    rready <= ($urandom_range(1023) < rready_rate);
    bready <= ($urandom_range(1023) < bready_rate);
    cycle++;
  end

endmodule
