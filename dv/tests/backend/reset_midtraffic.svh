  // reset in mid-traffic, then APB, AXI and stream accesses in the first cycle after it ends
  task automatic test_reset_midtraffic();
    int hold = 20;
    logic [31:0] data;
    logic [31:0] state;
    logic [31:0] reason;
    logic slverr;
    logic [63:0] records;
    eph_axi_txn early_read;
    eph_axi_txn early_write;
    longint release_cycle;
    int apb_first_ready;

    set_watchdog(400_000);
    bring_up();
    for (int i = 0; i < CFG.num_streams; i++) u_streams.configure(i, 60);
    u_streams.start();
    arm_capture();

    // traffic, then reset at a random point
    for (int w = 0; w < 8; w++) begin
      fork
        rt_worker(1000);
      join_none
    end
    wait_cycles(1500 + $urandom_range(600));
    rst_n <= 1'b0;
    wait_cycles(2);
    disable fork;
    be_write_busy.delete();
    be_read_busy.delete();

    // requests presented while reset is applied must wait
    early_read = u_axi.new_read(3, byte_of(burst_of(2, 1, 77, 5, cfg_hash)), 1);
    u_axi.start_read(early_read);
    start_line_write(4, burst_of(3, 1, 77, 6, cfg_hash), random_line(), '1, early_write);
    wait_cycles(hold);

    // release, with an APB read starting in the same cycle
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    fork
      u_apb.apb_read(RegId, data, slverr);
      begin
        apb_first_ready = -1;
        for (int c = 0; c < 8; c++) begin
          @(posedge clk);
          if (apb_psel && apb_penable && apb_pready && apb_first_ready < 0) apb_first_ready = c;
        end
      end
    join
    $display("reset_midtraffic: APB read in the first cycle after reset: data 0x%08x, slverr %0b, access phase ready after %0d cycles",
             data, slverr, apb_first_ready);
    tb_check(data == IdValue && !slverr, "APB read in the first cycle after reset failed");
    // rst_n is released through the two-stage synchronizer, so the block leaves reset on the second
    // edge and the access phase that starts with it is the first one the specification lets complete
    tb_check(apb_first_ready == 2, "APB access phase was not the first one after the synchronized release");

    // AXI before init is answered SLVERR, and stream records are discarded
    wait_done(early_read, 500);
    wait_done(early_write, 500);
    tb_check(early_read.resp.size() == 2 && early_read.resp[0] == RespSlverr && early_read.data[0] == '0,
             "read after reset, before init, not answered SLVERR with zero data");
    tb_check(early_write.bresp == RespSlverr, "write after reset, before init, not answered SLVERR");
    $display("reset_midtraffic: AR accepted %0d cycles and AW %0d cycles after reset ended", early_read.accept_cycle -
             release_cycle, early_write.accept_cycle - release_cycle);
    read_status64(RegRecordsLo, records);
    tb_check(records == 0, $sformatf("%0d records counted after reset without ARM", records));
    u_apb.read_ok(RegState, state);
    tb_check((state & StateCaptureMask) == StateIdle && (state & StateTimingLoaded) == 0,
             $sformatf("STATE 0x%08x after reset", state));

    // bring-up again and run traffic; the device keeps its rows and data
    u_streams.stop();
    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING after reset refused, reason %0d", reason));
    default_init_table(1);
    run_init(reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT after reset refused, reason %0d", reason));
    be_image.delete();
    rt_reads_done = 0;
    rt_writes_done = 0;
    for (int w = 0; w < 8; w++) begin
      fork
        rt_worker(60);
      join_none
    end
    wait fork;
    wait_quiet(100);
    $display("reset_midtraffic: %0d reads and %0d writes after reset", rt_reads_done, rt_writes_done);
  endtask
