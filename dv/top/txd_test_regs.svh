// Register access tests

class txd_test_regs;

  txd_env env;
  int checks;

  // Register image kept from the interface document, by word address
  logic [31:0] image[logic [15:0]];
  logic [31:0] rw_mask[logic [15:0]];

  function new(txd_env env);
    this.env = env;
  endfunction

  static task run_test(txd_env env, string name);
    txd_test_regs test = new(env);
    case (name)
      "regs_access": test.run_regs_access();
      "regs_gaps": test.run_regs_gaps();
      default: tb_error({"unknown register test ", name});
    endcase
  endtask

  // Write one register with byte strobes, and return the response
  task write_strb(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp);
    virtual txd_axil_if vif = env.axil.vif;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int unsigned waited = 0;
    env.axil.lock.get(1);
    while (!(aw_done && w_done)) begin
      vif.awvalid <= !aw_done;
      vif.awaddr  <= addr;
      vif.wvalid  <= !w_done;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) aw_done = 1'b1;
      if (vif.wvalid && vif.wready) w_done = 1'b1;
      if (++waited > env.axil.timeout) env.axil.stop($sformatf("AXI4-Lite: write 0x%04h not accepted", addr));
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b1;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.bvalid && vif.bready) break;
      if (++waited > env.axil.timeout) env.axil.stop($sformatf("AXI4-Lite: no write response for 0x%04h", addr));
    end
    resp = vif.bresp;
    vif.bready <= 1'b0;
    env.axil.accesses++;
    env.axil.lock.put(1);
  endtask

  // Check the response of an access
  function void expect_resp(logic [1:0] resp, logic [1:0] expected, string what);
    checks++;
    if (resp !== expected) tb_error($sformatf("%s: response %0d, expected %0d", what, resp, expected));
  endfunction

  // Read a register and compare it with a value under a mask
  task expect_value(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    checks++;
    env.expect_reg(addr, mask, value, what);
  endtask

  // Check INT_STATUS.reg_err, then clear it
  task expect_reg_err(bit expected, string what);
    logic [31:0] data;
    env.reg_read(REG_INT_STATUS, data);
    checks++;
    if (data[INT_REG_ERR] !== expected) begin
      tb_error($sformatf("%s: INT_STATUS.reg_err is %b, expected %b", what, data[INT_REG_ERR], expected));
    end
    if (data[INT_REG_ERR]) env.reg_write(REG_INT_STATUS, 32'h1 << INT_REG_ERR);
  endtask

  // A refused write answers SLVERR, sets reg_err and leaves the register as it was
  task expect_refused(logic [15:0] addr, logic [31:0] data, logic [31:0] mask, logic [31:0] kept, string what);
    logic [1:0] resp;
    write_strb(addr, data, 4'hF, resp);
    expect_resp(resp, 2'b10, {what, ", refused write"});
    expect_reg_err(1'b1, {what, ", refused write"});
    expect_value(addr, mask, kept, {what, " after a refused write"});
  endtask

  // A read of an unmapped address answers SLVERR and sets reg_err, and so does a write
  task expect_unmapped(logic [15:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    env.axil.read(addr, data, resp);
    expect_resp(resp, 2'b10, $sformatf("read of unmapped 0x%04h", addr));
    expect_reg_err(1'b1, $sformatf("read of unmapped 0x%04h", addr));
    write_strb(addr, 32'hFFFF_FFFF, 4'hF, resp);
    expect_resp(resp, 2'b10, $sformatf("write of unmapped 0x%04h", addr));
    expect_reg_err(1'b1, $sformatf("write of unmapped 0x%04h", addr));
  endtask

  // Merge the strobed bytes of a write into a word
  function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] word = old;
    for (int b = 0; b < 4; b++) if (strb[b]) word[8*b+:8] = data[8*b+:8];
    return word;
  endfunction

  // Write a read-write register with random data and strobes, and check it against the image
  task strobe_round(logic [15:0] addr, int count);
    logic [1:0] resp;
    for (int i = 0; i < count; i++) begin
      logic [31:0] data = $urandom();
      logic [ 3:0] strb = 4'($urandom_range(15));
      write_strb(addr, data, strb, resp);
      expect_resp(resp, 2'b00, $sformatf("strobed write 0x%04h", addr));
      image[addr] = merge(image[addr], data, strb) & rw_mask[addr];
      expect_value(addr, rw_mask[addr], image[addr], $sformatf(
                   "0x%04h after a write of 0x%08h, strobes %b", addr, data, strb));
    end
  endtask

  // Fields of a group descriptor word that can be written, from the interface document
  function logic [31:0] group_mask(int word);
    case (word * 4)
      GD_TBL_BASE_LO: return 32'hFFFF_FFFC;
      GD_TBL_BASE_HI, GD_CLASS_MAP_HI, GD_MATCH_BASE_HI: return 32'h0000_00FF;
      GD_TBL_CFG: return 32'h0000_071F;
      GD_START_STATE: return 32'h00FF_FFFF;
      GD_CLASS_MAP_LO: return 32'hFFFF_FFC0;
      GD_MATCH_BASE_LO: return 32'hFFFF_FFFC;
      GD_HOT_KEY: return 32'h0000_3F3F;
      GD_HOT_STATE: return 32'h80FF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  // Reset value of a group descriptor word: the start row's key is 4g + s and the hot row's 4g + 2 + s
  function logic [31:0] group_reset(int slot, int group, int word);
    if (word * 4 != GD_HOT_KEY) return 32'h0;
    return {18'd0, 6'(4 * group + 2 + slot), 2'd0, 6'(4 * group + slot)};
  endfunction

  function logic [15:0] group_addr(int slot, int group, int word);
    return REG_GROUP_BASE + 16'(slot * GROUP_SLOT_STRIDE + group * GROUP_STRIDE + 4 * word);
  endfunction

  function logic [15:0] profile_addr(int slot, int profile);
    return REG_PROFILE_BASE + 16'(slot * PROFILE_SLOT_STRIDE + 4 * profile);
  endfunction

  // PAR_INJECT word fields, refusals and cancel, and PAR_CAPTURE writes, before any COMMIT
  // The armed words name cluster 7, which no build has, so no write can take them.
  task check_parity_regs();
    logic [31:0] word;
    logic [31:0] armed_word;
    logic [ 1:0] resp;
    image[REG_PAR_INJECT] = 32'h0;
    rw_mask[REG_PAR_INJECT] = 32'h07FF_FFFF;
    for (int i = 0; i < 12; i++) begin
      logic [31:0] data = $urandom() & 32'h7FFF_FFFF;
      logic [ 3:0] strb = 4'($urandom_range(15));
      write_strb(REG_PAR_INJECT, data, strb, resp);
      expect_resp(resp, 2'b00, "PAR_INJECT write with armed clear");
      image[REG_PAR_INJECT] = merge(image[REG_PAR_INJECT], data, strb) & rw_mask[REG_PAR_INJECT];
      expect_value(REG_PAR_INJECT, '1, image[REG_PAR_INJECT], $sformatf(
                   "PAR_INJECT after a write of 0x%08h, strobes %b", data, strb));
    end
    word = image[REG_PAR_INJECT];

    // Kinds 5 to 7 cannot be armed
    for (int k = 5; k < 8; k++) begin
      expect_refused(REG_PAR_INJECT, 32'h8000_0000 | (32'(k) << PAR_KIND_LSB), '1, word, $sformatf(
                     "PAR_INJECT armed with kind %0d", k));
    end

    // Arm a class word of cluster 7, lane 3, slot 1, group 5, byte 0x41
    armed_word = (32'(PAR_CLASS) << PAR_KIND_LSB) | (32'd7 << PAR_UNIT_LSB) | (32'd3 << PAR_LANE_LSB) | 32'h1541;
    write_strb(REG_PAR_INJECT, 32'h8000_0000 | armed_word, 4'hF, resp);
    expect_resp(resp, 2'b00, "PAR_INJECT armed");
    expect_value(REG_PAR_INJECT, '1, 32'h8000_0000 | armed_word, "PAR_INJECT armed");
    env.clocks(50);
    expect_value(REG_PAR_INJECT, '1, 32'h8000_0000 | armed_word, "PAR_INJECT armed on a cluster the build lacks");

    // While armed, a write that leaves armed set is refused, whatever its strobes
    expect_refused(REG_PAR_INJECT, 32'h8000_0000 | (32'(PAR_L1_DATA) << PAR_KIND_LSB), '1,
                   32'h8000_0000 | armed_word, "PAR_INJECT armed again");
    write_strb(REG_PAR_INJECT, 32'h0000_1234, 4'b0011, resp);
    expect_resp(resp, 2'b10, "PAR_INJECT index write while armed");
    expect_reg_err(1'b1, "PAR_INJECT index write while armed");
    expect_value(REG_PAR_INJECT, '1, 32'h8000_0000 | armed_word, "PAR_INJECT after an index write while armed");

    // A write with armed clear cancels and takes the new word
    write_strb(REG_PAR_INJECT, 32'h0200_0042, 4'hF, resp);
    expect_resp(resp, 2'b00, "PAR_INJECT cancel");
    expect_reg_err(1'b0, "PAR_INJECT cancel");
    expect_value(REG_PAR_INJECT, '1, 32'h0200_0042, "PAR_INJECT after a cancel");
    env.reg_write(REG_PAR_INJECT, 32'h0);

    // PAR_CAPTURE takes any write and stays clear with no error found
    write_strb(REG_PAR_CAPTURE, 32'hFFFF_FFFF, 4'hF, resp);
    expect_resp(resp, 2'b00, "PAR_CAPTURE write of ones");
    write_strb(REG_PAR_CAPTURE, 32'h7FFF_FFFF, 4'hF, resp);
    expect_resp(resp, 2'b00, "PAR_CAPTURE write without valid");
    expect_value(REG_PAR_CAPTURE, '1, 32'h0, "PAR_CAPTURE after writes");
    expect_value(REG_INT_STATUS, 32'h1 << INT_PARITY, 32'h0, "INT_STATUS.parity with no error found");
    expect_reg_err(1'b0, "PAR_CAPTURE writes");
  endtask

  task run_regs_access();
    logic [31:0] data;
    logic [31:0] config_value;
    logic [1:0] resp;
    logic [15:0] addr;
    logic [15:0] unmapped[] = '{
        16'h003C,
        16'h0058,
        16'h00FC,
        16'h0174,
        16'h0178,
        16'h017C,
        16'h0328,
        16'h03FC,
        16'h0FFC,
        16'h1800,
        16'h2200,
        16'h3000,
        16'hFFFC
    };
    env.reset();
    env.check_ready();

    // Reset values of the block registers
    config_value = {8'($clog2(CTX_ENTRIES)), 8'($clog2(L2_BANK_BYTES)), 8'(NUM_LANES), 8'(NUM_CLUSTERS)};
    expect_value(REG_ID, '1, 32'h5458_4401, "ID");
    expect_value(REG_CONFIG, '1, config_value, "CONFIG");
    expect_value(REG_STATUS, 32'hFFF, 32'h1, "STATUS after reset");
    expect_value(REG_EPOCH, 32'hFFFF, 32'h0, "EPOCH after reset");
    expect_value(REG_SLOT_EPOCH, '1, 32'h0, "SLOT_EPOCH after reset");
    expect_value(REG_INT_STATUS, 32'h1FFF, 32'h0, "INT_STATUS after reset");
    expect_value(REG_INT_ENABLE, 32'h1FFF, 32'h0, "INT_ENABLE after reset");
    expect_value(REG_PAR_CAPTURE, '1, 32'h0, "PAR_CAPTURE after reset");
    expect_value(REG_PAR_INJECT, '1, 32'h0, "PAR_INJECT after reset");
    expect_value(REG_BYTE_LIMIT, '1, 32'h0010_0000, "BYTE_LIMIT after reset");
    expect_value(REG_WARP_CTRL, 32'hFFFF_003F, 32'h0100_0018, "WARP_CTRL after reset");
    expect_value(REG_CTX_BASE_LO, '1, 32'h0, "CTX_BASE_LO after reset");
    expect_value(REG_CTX_BASE_HI, 32'hFF, 32'h0, "CTX_BASE_HI after reset");
    expect_value(REG_CTX_FLOWS, 32'h1F, 32'd20, "CTX_FLOWS after reset");
    expect_value(REG_ERR_FLOW, 32'h800F_FFFF, 32'h0, "ERR_FLOW after reset");
    expect_value(REG_SLOT0_FLOWS, '1, 32'h0, "SLOT0_FLOWS after reset");
    expect_value(REG_SLOT1_FLOWS, '1, 32'h0, "SLOT1_FLOWS after reset");
    expect_value(REG_SLOT0_SEGS, '1, 32'h0, "SLOT0_SEGS after reset");
    expect_value(REG_SLOT1_SEGS, '1, 32'h0, "SLOT1_SEGS after reset");

    // Address bits [1:0] are ignored
    for (int b = 1; b < 4; b++) expect_value(REG_ID + 16'(b), '1, 32'h5458_4401, "ID at a byte address");

    // Counters and cluster counters read 0 after reset, clusters the build lacks included
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      if (n != CNT_CYCLES) expect_value(REG_CNT_BASE + 16'(4 * n), '1, 32'h0, $sformatf("CNT[%0d] after reset", n));
    end
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < 8; k++) begin
        expect_value(REG_CCNT_BASE + 16'(32 * c + 4 * k), '1, 32'h0, $sformatf("CCNT[%0d][%0d] after reset", c, k));
      end
    end
    for (int m = 0; m < 5; m++) begin
      for (int u = 0; u < 2; u++) begin
        expect_value(REG_PCNT_BASE + 16'(8 * m + 4 * u), '1, 32'h0, $sformatf("PCNT[%0d][%0d] after reset", m, u));
      end
    end

    // Group descriptors and profiles of both slots after reset
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int w = 0; w < 10; w++) begin
          expect_value(group_addr(s, g, w), '1, group_reset(s, g, w), $sformatf(
                       "GROUP[%0d][%0d] word %0d after reset", s, g, w));
        end
      end
      for (int p = 0; p < NUM_PROFILES; p++) begin
        expect_value(profile_addr(s, p), '1, 32'h0, $sformatf("PROFILE[%0d][%0d] after reset", s, p));
      end
    end

    // Interrupt enables and the interrupt line
    expect_reg_err(1'b0, "before any refused access");
    env.reg_write(REG_INT_ENABLE, 32'h1 << INT_REG_ERR);
    env.axil.read(16'h0058, data, resp);
    expect_resp(resp, 2'b10, "read of 0x0058");
    env.clocks(2);
    checks++;
    if (env.sys.irq !== 1'b1) tb_error("o_irq low with reg_err set and enabled");

    // Write-one-to-clear: zeros and unstrobed bytes leave the bit set
    write_strb(REG_INT_STATUS, 32'h0, 4'hF, resp);
    expect_resp(resp, 2'b00, "INT_STATUS write of zeros");
    expect_value(REG_INT_STATUS, 32'h1FFF, 32'h1 << INT_REG_ERR, "INT_STATUS after a write of zeros");
    write_strb(REG_INT_STATUS, 32'hFFFF_FFFF, 4'b1101, resp);
    expect_value(REG_INT_STATUS, 32'h1FFF, 32'h1 << INT_REG_ERR, "INT_STATUS after a write without byte 1");
    write_strb(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 4'b0010, resp);
    expect_value(REG_INT_STATUS, 32'h1FFF, 32'h0, "INT_STATUS after a write of one");
    env.clocks(2);
    checks++;
    if (env.sys.irq !== 1'b0) tb_error("o_irq high after reg_err was cleared");

    // Read-write block registers under random strobes
    image[REG_INT_ENABLE] = 32'h1 << INT_REG_ERR;
    rw_mask[REG_INT_ENABLE] = 32'h1FFF;
    image[REG_BYTE_LIMIT] = 32'h0010_0000;
    rw_mask[REG_BYTE_LIMIT] = 32'hFFFF_FFFF;
    image[REG_WARP_CTRL] = 32'h0100_0018;
    rw_mask[REG_WARP_CTRL] = 32'hFFFF_003F;
    image[REG_CTX_BASE_HI] = 32'h0;
    rw_mask[REG_CTX_BASE_HI] = 32'hFF;
    foreach (image[a]) strobe_round(a, 12);

    // Context array base and size before the first COMMIT
    env.reg_write(REG_CTX_BASE_LO, 32'h1234_5640);
    expect_value(REG_CTX_BASE_LO, '1, 32'h1234_5640, "CTX_BASE_LO before COMMIT");
    env.reg_write(REG_CTX_FLOWS, 32'd1);
    expect_value(REG_CTX_FLOWS, 32'h1F, 32'd1, "CTX_FLOWS of 1");
    env.reg_write(REG_CTX_FLOWS, 32'd20);
    expect_value(REG_CTX_FLOWS, 32'h1F, 32'd20, "CTX_FLOWS of 20");
    expect_refused(REG_CTX_FLOWS, 32'd21, 32'h1F, 32'd20, "CTX_FLOWS of 21");
    expect_refused(REG_CTX_FLOWS, 32'd31, 32'h1F, 32'd20, "CTX_FLOWS of 31");

    // Read-only registers refuse writes
    expect_refused(REG_ID, 32'h0, '1, 32'h5458_4401, "ID");
    expect_refused(REG_CONFIG, 32'h0, '1, config_value, "CONFIG");
    expect_refused(REG_STATUS, 32'h7FF, 32'h7FF, 32'h1, "STATUS");
    expect_refused(REG_EPOCH, 32'h5, 32'hFFFF, 32'h0, "EPOCH");
    expect_refused(REG_SLOT_EPOCH, 32'h5_0005, '1, 32'h0, "SLOT_EPOCH");
    expect_refused(REG_ERR_FLOW, 32'h8000_0003, '1, 32'h0, "ERR_FLOW");
    expect_refused(REG_SLOT0_FLOWS, 32'h1, '1, 32'h0, "SLOT0_FLOWS");
    expect_refused(REG_SLOT1_FLOWS, 32'h1, '1, 32'h0, "SLOT1_FLOWS");
    expect_refused(REG_SLOT0_SEGS, 32'h1, '1, 32'h0, "SLOT0_SEGS");
    expect_refused(REG_SLOT1_SEGS, 32'h1, '1, 32'h0, "SLOT1_SEGS");
    expect_refused(REG_CNT_BASE + 16'(4 * CNT_SEG_IN), 32'h7, '1, 32'h0, "CNT[0]");
    expect_refused(REG_CCNT_BASE + 16'(4 * CCNT_STEPS), 32'h7, '1, 32'h0, "CCNT[0][0]");
    expect_refused(REG_CCNT_BASE + 16'(32 * 3 + 4 * 7), 32'h7, '1, 32'h0, "CCNT[3][7]");
    expect_refused(REG_PCNT_BASE, 32'h7, '1, 32'h0, "PCNT[0][0]");
    expect_refused(REG_PCNT_BASE + 16'h24, 32'h7, '1, 32'h0, "PCNT[4][1]");

    // Parity capture and injection registers
    check_parity_regs();

    // FLOW_ADJ is refused while the slot's count is zero
    write_strb(REG_FLOW_ADJ, 32'h0, 4'hF, resp);
    expect_resp(resp, 2'b10, "FLOW_ADJ of slot 0 with no flow bound");
    expect_reg_err(1'b1, "FLOW_ADJ of slot 0 with no flow bound");
    write_strb(REG_FLOW_ADJ, 32'h1, 4'hF, resp);
    expect_resp(resp, 2'b10, "FLOW_ADJ of slot 1 with no flow bound");
    expect_reg_err(1'b1, "FLOW_ADJ of slot 1 with no flow bound");

    // Unmapped addresses
    foreach (unmapped[i]) expect_unmapped(unmapped[i]);
    if (!env.lookaside) begin
      expect_unmapped(16'h0200);
      expect_unmapped(16'h02FC);
    end

    // Group descriptors of the free slot 1, every word of a few groups under random strobes
    for (int g = 0; g < NUM_GROUPS; g += 5) begin
      for (int w = 0; w < 10; w++) begin
        addr = group_addr(1, g, w);
        image[addr] = group_reset(1, g, w);
        rw_mask[addr] = group_mask(w);
        strobe_round(addr, 4);
      end
    end

    // Profiles of slot 1: a count above 4 is refused
    for (int p = 0; p < NUM_PROFILES; p += 21) begin
      addr = profile_addr(1, p);
      image[addr] = 32'h0;
      rw_mask[addr] = 32'h0007_FFFF;
      for (int i = 0; i < 6; i++) begin
        logic [31:0] value = {13'd0, 3'($urandom_range(4)), 16'($urandom())};
        logic [ 3:0] strb = 4'($urandom_range(15));
        write_strb(addr, value, strb, resp);
        expect_resp(resp, 2'b00, "profile write");
        image[addr] = merge(image[addr], value, strb) & rw_mask[addr];
        expect_value(addr, rw_mask[addr], image[addr], $sformatf("PROFILE[1][%0d]", p));
      end
      expect_refused(addr, 32'h0005_0000, 32'h0007_FFFF, image[addr], $sformatf("PROFILE[1][%0d] count 5", p));
      expect_refused(addr, 32'h0007_1234, 32'h0007_FFFF, image[addr], $sformatf("PROFILE[1][%0d] count 7", p));
    end

    // Put slot 1 and the block registers back as they were after reset
    foreach (image[a]) begin
      if (a >= REG_GROUP_BASE) begin
        env.reg_write(a, a >= REG_PROFILE_BASE ? 32'h0 : group_reset(
                      1, (int'(a) / GROUP_STRIDE) % NUM_GROUPS, (int'(a) % GROUP_STRIDE) / 4));
      end
    end
    env.reg_write(REG_BYTE_LIMIT, 32'h0010_0000);
    env.reg_write(REG_WARP_CTRL, 32'h0100_0018);
    env.reg_write(REG_CTX_BASE_LO, 32'h0);
    env.reg_write(REG_CTX_BASE_HI, 32'h0);
    env.reg_write(REG_INT_ENABLE, 32'h0);

    // Commit the case into slot 0
    env.program_and_commit();
    expect_value(REG_STATUS, 32'hFFF, 32'h1 | 32'h2 | (32'(SLOT_ACTIVE) << ST_SLOT0_STATE) | (32'h1 << ST_INPUT_OPEN),
                 "STATUS after the first COMMIT");
    expect_value(REG_EPOCH, 32'hFFFF, 32'h1, "EPOCH after the first COMMIT");
    expect_value(REG_SLOT_EPOCH, '1, 32'h1, "SLOT_EPOCH after the first COMMIT");

    // The context layout is fixed from the first COMMIT
    env.reg_read(REG_CTX_BASE_LO, data);
    expect_refused(REG_CTX_BASE_LO, data ^ 32'h0001_0000, '1, data, "CTX_BASE_LO after COMMIT");
    env.reg_read(REG_CTX_BASE_HI, data);
    expect_refused(REG_CTX_BASE_HI, data ^ 32'h1, 32'hFF, data, "CTX_BASE_HI after COMMIT");
    env.reg_read(REG_CTX_FLOWS, data);
    expect_refused(REG_CTX_FLOWS, 32'd3, 32'h1F, data, "CTX_FLOWS after COMMIT");

    // Descriptors and profiles of the active slot refuse writes
    for (int w = 0; w < 10; w++) begin
      addr = group_addr(0, 1, w);
      env.reg_read(addr, data);
      expect_refused(addr, ~data, group_mask(w), data, $sformatf("GROUP[0][1] word %0d of the active slot", w));
    end
    env.reg_read(profile_addr(0, 0), data);
    expect_refused(profile_addr(0, 0), data ^ 32'h1, '1, data, "PROFILE[0][0] of the active slot");

    // A COMMIT of the active slot is refused and sets commit_err
    write_strb(REG_COMMIT, 32'h0, 4'hF, resp);
    expect_resp(resp, 2'b10, "COMMIT of the active slot");
    expect_reg_err(1'b1, "COMMIT of the active slot");
    expect_value(REG_STATUS, 32'h1 << ST_COMMIT_ERR, 32'h1 << ST_COMMIT_ERR, "STATUS.commit_err");
    expect_value(REG_EPOCH, 32'hFFFF, 32'h1, "EPOCH after a refused COMMIT");

    // The write-only registers are mapped
    env.reg_read(REG_COMMIT, data);
    env.reg_read(REG_FLOW_ADJ, data);
    expect_reg_err(1'b0, "reads of COMMIT and FLOW_ADJ");

    // Scan the case with the registers as the case set them
    env.traffic_start_cycle = tb_cycle;
    env.send_case();
    env.wait_idle();
    env.check_counters();
    tb_note($sformatf("%0d register checks", checks));
  endtask

  // A group descriptor has ten words, so words 10 to 15 of its 64 bytes are unmapped
  task run_regs_gaps();
    env.reset();
    env.check_ready();
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < NUM_GROUPS; g += NUM_GROUPS - 1) begin
        for (int w = 10; w < 16; w++) expect_unmapped(group_addr(s, g, w));
      end
    end
    env.program_and_commit();
    env.traffic_start_cycle = tb_cycle;
    env.send_case();
    env.wait_idle();
    env.check_counters();
    tb_note($sformatf("%0d register checks", checks));
  endtask

endclass
