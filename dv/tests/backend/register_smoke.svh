  task automatic test_register_smoke();
    logic [31:0] data;
    logic slverr;
    u_apb.verbose = 1;
    apb_read(RegId, data, slverr);
    tb_check(data == IdValue && !slverr, $sformatf("ID reads 0x%08x, slverr %0b", data, slverr));
    apb_read(RegState, data, slverr);
    apb_read(12'h3f0, data, slverr);
    tb_check(slverr && data == 0, "unmapped address gives PSLVERR and reads zero");
    apb_write(RegCmd, 32'h3, slverr);
    tb_check(slverr, "CMD with two bits set is refused");
    apb_read(RegCmdError, data, slverr);
    tb_check(data == ErrCommand, $sformatf("CMD_ERROR %0d after a two-bit command", data));
    u_apb.verbose = 0;
    bring_up();
  endtask
