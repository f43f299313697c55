  // stimulus for the models alone, with the controller's DFI outputs bypassed
  typedef struct {
    logic [3:0] cmd;
    logic [BankGroupBits-1:0] bg;
    logic [BankIndexBits-1:0] bank;
    logic [DfiAddrWidth-1:0] addr;
  } direct_slot_t;

  direct_slot_t direct_slots[longint];
  logic [DfiDataWidth+DfiMaskWidth-1:0] direct_beats[longint];
  bit direct_enables[longint];
  logic [DfiDataWidth-1:0] direct_returned[$];

  always @(posedge clk) begin
    for (int p = 0; p < DfiPhases; p++) begin
      automatic longint t = 4 * (cycle + 1) + p;
      automatic direct_slot_t slot = '{cmd: 4'd0, bg: '0, bank: '0, addr: '0};
      if (direct_slots.exists(t)) begin
        slot = direct_slots[t];
        direct_slots.delete(t);
      end
      direct_cmd[p] <= slot.cmd;
      direct_bg[p] <= slot.bg;
      direct_bank[p] <= slot.bank;
      direct_addr[p] <= slot.addr;
      direct_wrdata_en[p] <= direct_beats.exists(t);
      direct_wrdata[p] <= direct_beats.exists(t) ? direct_beats[t][DfiDataWidth-1:0] : '0;
      direct_wrdata_mask[p] <= direct_beats.exists(t) ? direct_beats[t][DfiDataWidth+:DfiMaskWidth] : '0;
      direct_rddata_en[p] <= direct_enables.exists(t);
      if (direct_beats.exists(t)) direct_beats.delete(t);
      if (direct_enables.exists(t)) direct_enables.delete(t);
      if (direct_dfi && dfi_rddata_valid[p]) direct_returned.push_back(dfi_rddata[p]);
    end
  end

  function automatic void direct_issue(input longint t, input eph_cmd_e cmd, input int bg,
                                       input int bank, input int addr,
                                       input logic [LineBits-1:0] data = '0,
                                       input logic [LineBytes-1:0] mask = '0);
    direct_slots[t] = '{cmd: cmd, bg: 3'(bg), bank: 2'(bank), addr: 18'(addr)};
    for (int k = 0; k < BurstPhases; k++) begin
      if (cmd == CmdWr)
        direct_beats[t+cfg_timing.tcwl+k] = {mask[8*k+:8], data[64*k+:64]};
      if (cmd == CmdRd) direct_enables[t+cfg_timing.tcl+k] = 1;
    end
  endfunction

  function automatic logic [LineBits-1:0] pattern_line(input int salt);
    logic [LineBits-1:0] line;
    for (int w = 0; w < LineBits / 32; w++) line[32*w+:32] = 32'(salt * 7919 + w * 104729) ^ 32'h3c5a_0f96;
    return line;
  endfunction

  task automatic expect_errors(input string step, input int device_before, input int phy_before,
                               input int device_expected, input int phy_expected);
    int device_seen = int'(u_phy.u_device.errors) - device_before;
    int phy_seen = int'(u_phy.errors) - phy_before;
    if (device_seen != device_expected || phy_seen != phy_expected)
      tb_error($sformatf("%s: device flagged %0d (expected %0d), phy flagged %0d (expected %0d)", step,
                         device_seen, device_expected, phy_seen, phy_expected));
  endtask

  task automatic test_model_selftest();
    longint t0;
    int device_before;
    int phy_before;
    logic [LineBits-1:0] line = pattern_line(1);
    logic [LineBits-1:0] seen;
    logic [LineBytes-1:0] mask = 64'h00ff_0000_0000_0f00;

    direct_dfi = 1;
    u_phy.u_device.set_timing(cfg_timing, 4);
    u_phy.u_device.initialized = 1;
    wait_cycles(4);
    t0 = 4 * (cycle + 8);

    // legal sequence on two banks
    direct_issue(t0, CmdAct, 0, 0, 5);
    direct_issue(t0 + 8, CmdAct, 1, 0, 7);
    direct_issue(t0 + 39, CmdWr, 0, 0, 3 << 4, line, mask);
    direct_issue(t0 + 47, CmdWr, 1, 0, 9 << 4, ~line);
    direct_issue(t0 + 109, CmdRd, 0, 0, 3 << 4);
    direct_issue(t0 + 157, CmdPre, 0, 0, 0);
    direct_issue(t0 + 165, CmdPre, 1, 0, 0);
    wait_cycles(70);
    expect_errors("legal sequence", 0, 0, 0, 0);
    seen = '0;
    tb_check(direct_returned.size() == BurstPhases, $sformatf("%0d read words returned", direct_returned.size()));
    foreach (direct_returned[k]) if (k < BurstPhases) seen[64*k+:64] = direct_returned[k];
    for (int i = 0; i < LineBytes; i++) begin
      logic [7:0] expected = mask[i] ? u_phy.u_device.initial_line(u_phy.u_device.key(0, 5, 3))[8*i+:8]
                                     : line[8*i+:8];
      if (seen[8*i+:8] !== expected) begin
        tb_error($sformatf("read back byte %0d = %02x, expected %02x", i, seen[8*i+:8], expected));
        break;
      end
    end
    tb_check(dram_read_line(burst_of(1, 0, 7, 9, cfg_hash)) == ~line, "backdoor read of bg1 row 7 col 9");

    // illegal commands, each flagged once
    u_phy.u_device.quiet = 1;
    u_phy.quiet = 1;
    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdRd, 2, 0, 0);
    wait_cycles(30);
    expect_errors("RD to a closed bank", device_before, phy_before, 1, 0);

    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdAct, 0, 1, 11);
    direct_issue(t0 + 1, CmdAct, 1, 1, 11);
    wait_cycles(10);
    expect_errors("ACT on the second CA clock", device_before, phy_before, 1, 1);

    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdAct, 2, 1, 12);
    direct_issue(t0 + 20, CmdPre, 2, 1, 0);
    direct_issue(t0 + 30, CmdAct, 2, 1, 13);
    wait_cycles(20);
    expect_errors("tRAS, tRP and tRC", device_before, phy_before, 3, 0);

    t0 = 4 * (cycle + 30);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdWr, 0, 1, 0, line);
    direct_issue(t0 + 8, CmdWr, 0, 1, 1 << 4, line);
    direct_issue(t0 + 56, CmdRd, 0, 1, 0);
    wait_cycles(60);
    expect_errors("tCCD_L_WR, tWTR_L and tWTR_S", device_before, phy_before, 3, 0);

    // the device and PHY counts were expected; clear them
    wait_cycles(40);
    u_phy.u_device.errors = 0;
    u_phy.errors = 0;
    u_phy.u_device.quiet = 0;
    u_phy.quiet = 0;
    direct_dfi = 0;
  endtask
