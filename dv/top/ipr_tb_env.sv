class ipr_tb_occ;
  int unsigned desc[256];
  int dindex;
  int fdm;
  int reason;
  int seq_start;
  int last;
  int arm;
  int bound;
  longint arm_cycle;
  longint last_cycle;
  bit long_class;
  int support;
  int smask;
  int toffset;
  int limit_short;
  int limit_long;
  int fabric;
  bit jumped;
  bit drop_ok;
  bit stream_taken;
  bit no_bound;
  int single_pre[8];
  real single_delay[8];
  int detect_fo[$];
  int detect_pre[$];
  real detect_delay[$];
  real delay_tol = 1.0;
  bit others_ok;
  bit no_detection;
  bit computed;
  int unsigned recs[1088];
  int seen;
  int dropped_seen;
endclass

module ipr_tb_env;
  import ipr_tb_pkg::*;

  localparam longint DESC_BASE = 40'h12_0000_0000;
  localparam longint RPT_BASE = 40'h34_0010_0000;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // block ports
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [255:0] s_axis_rx_tdata;
  logic [7:0] s_axis_rx_tuser;
  logic [7:0] s_axis_rx_tvalid;
  logic [7:0] s_axis_rx_tready;
  logic slot_strobe;
  logic [9:0] slot_sfn;
  logic [4:0] slot_num;
  logic irq;

  ipr_top dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .slot_strobe     (slot_strobe),
      .slot_sfn        (slot_sfn),
      .slot_num        (slot_num),
      .irq             (irq)
  );

  ipr_tb_axil_master axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  ipr_tb_axi_mem mem (
      .clk    (clk),
      .rst_n  (mem_rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  ipr_tb_rx rx (
      .clk        (clk),
      .cycle      (cycle),
      .tdata      (s_axis_rx_tdata),
      .tuser      (s_axis_rx_tuser),
      .tvalid     (s_axis_rx_tvalid),
      .tready     (s_axis_rx_tready),
      .slot_strobe(slot_strobe),
      .slot_sfn   (slot_sfn),
      .slot_num   (slot_num)
  );

  // run state
  string test_name = "top";
  longint watchdog_cycles = 2_000_000;
  int compared = 0;
  int reset_epoch = 0;
  bit consumer_busy = 0;
  bit locked = 0;
  bit soft_held = 0;

  // rings as software sees them
  int desc_log2 = 6;
  int rpt_log2 = 4;
  int desc_prod = 0;
  int rpt_cons = 0;
  bit enable_bit = 0;
  bit consumer_on = 0;
  int consumer_period = 1500;
  int cons_issued = 0;

  // shadow set mirror
  int staged_alpha = ALPHA_RESET;
  int staged_beta = BETA_RESET;
  int staged_short = LIMIT_SHORT_RESET;
  int staged_long = LIMIT_LONG_RESET;
  int staged_offset = 0;
  int staged_fabric = FABRIC_RESET;
  int staged_gamma = GAMMA_RESET;
  int act_offset = 0;
  int act_short = LIMIT_SHORT_RESET;
  int act_long = LIMIT_LONG_RESET;
  int act_fabric = FABRIC_RESET;
  bit commit_pending = 0;
  bit held_pending = 0;
  longint commit_cycle = 0;
  longint ab_cycle[$];
  int ab_alpha[$];
  int ab_beta[$];
  int ab_gamma[$];
  longint held_cycle = -1;

  // expectations
  ipr_tb_occ occs[$];
  ipr_tb_occ expect_occ[$];
  int expect_fo[$];
  int next_log = 0;
  int rec_number = 0;
  longint last_b_cycle = 0;
  longint jump_cycle = -1;
  int damage_mask[$];
  int damage_lo[$];
  int damage_hi[$];
  bit damage_maybe[$];
  int worst_short = 0;
  int worst_long = 0;
  int records_total = 0;
  int valid_records = 0;
  int detections = 0;

  // the counter locks at the first strobe out of either reset
  always @(posedge clk) if (slot_strobe && rst_n && !soft_held) locked = 1;

  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  // watchdog
  always @(posedge clk) begin
    if (cycle == watchdog_cycles) begin
      fail($sformatf("watchdog expired at cycle %0d", cycle));
      report_end();
    end
  end

  // register access
  task automatic wr(bit [11:0] addr, int unsigned data, bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    int epoch = reset_epoch;
    axil.write(addr, data, strb, resp);
    if (resp != 2'b00 && epoch == reset_epoch)
      fail($sformatf("write of %h to register %h answered %0d", data, addr, resp));
  endtask

  task automatic rd(bit [11:0] addr, output int unsigned data);
    bit [1:0] resp;
    bit [31:0] value;
    int epoch = reset_epoch;
    axil.read(addr, value, resp);
    data = value;
    if (resp != 2'b00 && epoch == reset_epoch) fail($sformatf("read of register %h answered %0d", addr, resp));
  endtask

  task automatic expect_reg(bit [11:0] addr, int unsigned value, int unsigned mask = '1,
                            string what = "");
    int unsigned data;
    rd(addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf("register %h %s reads %h, expected %h (mask %h)", addr, what, data, value,
                     mask));
  endtask

  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_until(longint c);
    while (cycle < c) @(posedge clk);
  endtask

  // reset and bring-up
  task automatic apply_reset(int cycles = 16);
    @(posedge clk);
    rst_n <= 1'b0;
    mem_rst_n <= 1'b0;
    locked = 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic void forget_outstanding();
    expect_occ.delete();
    expect_fo.delete();
    next_log = mem.log.size();
    rec_number = 0;
    desc_prod = 0;
    rpt_cons = 0;
    cons_issued = 0;
    ipr_model_reset();
    ipr_model_set_active(act_offset, act_short, act_long, act_fabric);
  endfunction

  function automatic void mirror_reset();
    staged_alpha = ALPHA_RESET;
    staged_beta = BETA_RESET;
    staged_short = LIMIT_SHORT_RESET;
    staged_long = LIMIT_LONG_RESET;
    staged_offset = 0;
    staged_fabric = FABRIC_RESET;
    staged_gamma = GAMMA_RESET;
    act_offset = 0;
    act_short = LIMIT_SHORT_RESET;
    act_long = LIMIT_LONG_RESET;
    act_fabric = FABRIC_RESET;
    commit_pending = 0;
    held_pending = 0;
    ab_cycle.delete();
    ab_alpha.delete();
    ab_beta.delete();
    ab_gamma.delete();
    ab_cycle.push_back(0);
    ab_alpha.push_back(ALPHA_RESET);
    ab_beta.push_back(BETA_RESET);
    ab_gamma.push_back(GAMMA_RESET);
    enable_bit = 0;
    consumer_on = 0;
  endfunction

  task automatic check_reset_values();
    expect_reg(REG_ID, ID_VALUE, '1, "ID");
    expect_reg(REG_CTRL, 0, 32'hF, "CTRL");
    expect_reg(REG_INT_STATUS, 0, 32'hFF, "INT_STATUS");
    expect_reg(REG_INT_ENABLE, 0, 32'hFF, "INT_ENABLE");
    expect_reg(REG_DESC_PROD, 0, 32'hFFFF, "DESC_PROD");
    expect_reg(REG_DESC_CONS, 0, 32'hFFFF, "DESC_CONS");
    expect_reg(REG_RPT_PROD, 0, 32'hFFFF, "RPT_PROD");
    expect_reg(REG_RPT_CONS, 0, 32'hFFFF, "RPT_CONS");
    expect_reg(REG_ALPHA, ALPHA_RESET, 32'hFFFF, "ALPHA");
    expect_reg(REG_BETA, BETA_RESET, 32'hFFFF, "BETA");
    expect_reg(REG_LIMIT_SHORT, LIMIT_SHORT_RESET, 32'hFFFFF, "LIMIT_SHORT");
    expect_reg(REG_LIMIT_LONG, LIMIT_LONG_RESET, 32'hFFFFF, "LIMIT_LONG");
    expect_reg(REG_TIMING_OFFSET, 0, 32'h3FFFF, "TIMING_OFFSET");
    expect_reg(REG_FABRIC_ALLOW, FABRIC_RESET, 32'hFFFF, "FABRIC_ALLOW");
    expect_reg(REG_ACT_BASE + 0, ALPHA_RESET, 32'hFFFF, "ACT_ALPHA");
    expect_reg(REG_ACT_BASE + 4, BETA_RESET, 32'hFFFF, "ACT_BETA");
    expect_reg(REG_ACT_BASE + 8, LIMIT_SHORT_RESET, 32'hFFFFF, "ACT_LIMIT_SHORT");
    expect_reg(REG_ACT_BASE + 12, LIMIT_LONG_RESET, 32'hFFFFF, "ACT_LIMIT_LONG");
    expect_reg(REG_ACT_BASE + 16, 0, 32'h3FFFF, "ACT_TIMING_OFFSET");
    expect_reg(REG_ACT_BASE + 20, FABRIC_RESET, 32'hFFFF, "ACT_FABRIC_ALLOW");
    for (int i = 0; i < 9; i++) expect_reg(REG_CNT_ACCEPT + 4 * i, 0, '1, "counter");
  endtask

  // cancellation level, staged and active
  task automatic check_gamma_values(int staged = GAMMA_RESET, int active = GAMMA_RESET);
    expect_reg(REG_GAMMA, staged, 32'hFFFFFF, "GAMMA");
    expect_reg(REG_ACT_BASE + 24, active, 32'hFFFFFF, "ACT_GAMMA");
  endtask

  task automatic program_rings(int dlog2 = 6, int rlog2 = 4);
    desc_log2 = dlog2;
    rpt_log2 = rlog2;
    wr(REG_DESC_BASE_LO, DESC_BASE[31:0]);
    wr(REG_DESC_BASE_HI, 32'(DESC_BASE[39:32]));
    wr(REG_DESC_SIZE, dlog2);
    wr(REG_RPT_BASE_LO, RPT_BASE[31:0]);
    wr(REG_RPT_BASE_HI, 32'(RPT_BASE[39:32]));
    wr(REG_RPT_SIZE, rlog2);
    wr(REG_INT_ENABLE, 32'hFF);
  endtask

  task automatic set_enable(bit on);
    enable_bit = on;
    wr(REG_CTRL, 32'(on));
  endtask

  // start from reset, locked to the strobe
  task automatic bring_up(int sfn = SFN0, int slot = 0, int dlog2 = 6, int rlog2 = 4);
    int unsigned status;
    ipr_gen_reset(7);
    mirror_reset();
    forget_outstanding();
    apply_reset();
    check_reset_values();
    program_rings(dlog2, rlog2);
    set_enable(1);
    consumer_on = 1;
    rx.start(cycle + 400 + SLOT_CYCLES, sfn, slot);
    wait_until(rx.slot_cycle[0] + 2000);
    rd(REG_STATUS, status);
    if (!status[ST_LOCKED]) fail("counter not locked after the first strobe");
  endtask

  // shadow set
  task automatic stage(bit [11:0] addr, int value);
    wr(addr, value);
    case (addr)
      REG_ALPHA: staged_alpha = value & 'hFFFF;
      REG_BETA: staged_beta = value & 'hFFFF;
      REG_LIMIT_SHORT: staged_short = value & 'hFFFFF;
      REG_LIMIT_LONG: staged_long = value & 'hFFFFF;
      REG_TIMING_OFFSET: staged_offset = value << 14 >>> 14;
      REG_FABRIC_ALLOW: staged_fabric = value & 'hFFFF;
      REG_GAMMA: staged_gamma = value & 'hFFFFFF;
      default: ;
    endcase
  endtask

  task automatic commit();
    wr(REG_CTRL, 32'(enable_bit) | (1 << CTRL_COMMIT));
    commit_pending = 1;
    commit_cycle = cycle;
  endtask

  function automatic bit nothing_held();
    return expect_occ.size() == 0 && cycle - last_b_cycle > 200;
  endfunction

  always @(posedge clk) begin
    if (slot_strobe && rst_n) begin
      if (commit_pending && cycle > commit_cycle + 4) begin
        ab_cycle.push_back(cycle);
        ab_alpha.push_back(staged_alpha);
        ab_beta.push_back(staged_beta);
        ab_gamma.push_back(staged_gamma);
        commit_pending = 0;
        held_pending = 1;
      end
      if (held_pending && nothing_held()) begin
        act_offset = staged_offset;
        act_short = staged_short;
        act_long = staged_long;
        act_fabric = staged_fabric;
        held_pending = 0;
        held_cycle = cycle;
        ipr_model_set_active(act_offset, act_short, act_long, act_fabric);
      end
    end
  end

  // descriptors
  task automatic push(input int unsigned desc[256], output ipr_tb_occ occ, input bit late_ok = 0);
    longint unsigned addr = DESC_BASE + longint'(desc_prod % (1 << desc_log2)) * ENTRY_BYTES;
    int now = rx.time_of_cycle(cycle);
    int seq_start;
    int last;
    int arm;
    int bound;
    occ = new();
    occ.desc = desc;
    occ.dindex = desc_prod & 'hFFFF;
    occ.fdm = fdm_of(desc);
    occ.toffset = act_offset;
    occ.limit_short = act_short;
    occ.limit_long = act_long;
    occ.fabric = act_fabric;
    occ.long_class = is_long(desc);
    occ.support = support_of(desc);
    occ.smask = ipr_desc_field(desc, "SMASK");
    for (int f = 0; f < 8; f++) begin
      occ.single_pre[f] = -1;
      occ.single_delay[f] = -1.0;
    end
    for (int w = 0; w < 256; w++) mem.write32(addr + 4 * w, desc[w]);
    ipr_model_set_active(act_offset, act_short, act_long, act_fabric);
    occ.reason = ipr_model_admit(desc, occ.dindex, now / FRAME_SAMPLES, now % FRAME_SAMPLES,
                                 int'(locked), seq_start, last, arm, bound);
    occ.seq_start = seq_start;
    occ.last = last;
    occ.arm = arm;
    occ.bound = bound;
    occ.arm_cycle = rx.cycle_of_time(arm) + 64;
    occ.last_cycle = rx.cycle_of_time(last);
    if (occ.reason == R_ACCEPT && ipr_time_diff(arm, now) < 64 + 1500)
      fail($sformatf("testbench: descriptor %0d pushed %0d samples before its arm point",
                     occ.dindex, ipr_time_diff(arm, now)));
    if (occ.reason == R_LATE && !late_ok && ipr_time_diff(now, arm) < 1500 &&
        ipr_time_diff(now, arm) > -1564)
      fail($sformatf("testbench: LATE descriptor %0d too close to its arm point", occ.dindex));
    if (occ.reason == R_ACCEPT && occ.last_cycle < 0)
      fail($sformatf("testbench: occasion %0d lies outside the slot plan", occ.dindex));
    $display("[%0d] push d%0d %s arm %0d last %0d bound %0d fdm %0d", cycle, occ.dindex,
             reason_name(occ.reason), arm, last, bound, occ.fdm);
    occs.push_back(occ);
    for (int f = 0; f < occ.fdm; f++) begin
      expect_occ.push_back(occ);
      expect_fo.push_back(f);
    end
    desc_prod++;
  endtask

  task automatic publish();
    wr(REG_DESC_PROD, desc_prod & 'hFFFF);
  endtask

  task automatic submit(input int unsigned desc[256], output ipr_tb_occ occ);
    push(desc, occ);
    publish();
  endtask

  // short formats at L = 139, frequency occasions side by side around DC
  function automatic void make_short(output int unsigned desc[256], input int fmt, input int scs,
                                     input int fdm_log2, input int smask, input int cookie,
                                     input int sfn, input int subframe, input int nslot,
                                     input int l0, input int nt, input int ndur, input int u0,
                                     input int ncs, input int npre);
    int fdm = 1 << fdm_log2;
    for (int w = 0; w < 256; w++) desc[w] = 0;
    if (ipr_desc_build(desc, fmt, scs, L_139, 0, fdm_log2, smask, cookie) != 0)
      fail($sformatf("testbench: format %0d at SCS %0d cannot be built", fmt, scs));
    if (ipr_desc_set_time(desc, sfn, subframe, nslot, l0, nt, ndur) != 0)
      fail($sformatf("testbench: occasion time of format %0d cannot be set", fmt));
    for (int f = 0; f < fdm; f++) void'(ipr_desc_set_bin(desc, f, -(fdm * 139) / 2 + 139 * f));
    if (ipr_desc_set_preambles(desc, u0, ncs, npre) < 0)
      fail("testbench: preamble table cannot be built");
  endfunction

  // any mode, frequency occasions side by side around DC
  function automatic void make_occasion(output int unsigned desc[256], input int fmt,
                                        input int scs, input int lcode, input int wide,
                                        input int fdm_log2, input int smask, input int cookie,
                                        input int sfn, input int subframe, input int nslot,
                                        input int l0, input int u0, input int ncs,
                                        input int npre);
    int fdm = 1 << fdm_log2;
    int length = lcode == L_139 ? 139 : lcode == L_571 ? 571 : lcode == L_839 ? 839 : 1151;
    for (int w = 0; w < 256; w++) desc[w] = 0;
    if (ipr_desc_build(desc, fmt, scs, lcode, wide, fdm_log2, smask, cookie) != 0)
      fail($sformatf("testbench: format %0d at SCS %0d L code %0d wide %0d cannot be built", fmt,
                     scs, lcode, wide));
    if (ipr_desc_set_time(desc, sfn, subframe, nslot, l0, 0, -1) != 0)
      fail($sformatf("testbench: occasion time of format %0d cannot be set", fmt));
    for (int f = 0; f < fdm; f++)
      void'(ipr_desc_set_bin(desc, f, -(fdm * length) / 2 + length * f));
    if (ipr_desc_set_preambles(desc, u0, ncs, npre) < 0)
      fail("testbench: preamble table cannot be built");
  endfunction

  // cancellation count through the model's descriptor build
  function automatic void set_k(ref int unsigned desc[256], input int k);
    if (ipr_desc_set_k(desc, k) != 0) fail($sformatf("testbench: K = %0d cannot be set", k));
  endfunction

  // the model's record of one frequency occasion
  function automatic void model_record(ipr_tb_occ occ, int fo, output rec_t rec);
    if (!occ.computed) compute(occ);
    for (int w = 0; w < REC_WORDS; w++) rec[w] = occ.recs[REC_WORDS*fo+w];
  endfunction

  function automatic int cancelled_count(rec_t rec);
    int n = 0;
    for (int p = 0; p < 64; p++) n += ipr_rec_cancelled(rec, p);
    return n;
  endfunction

  function automatic string cancelled_text(rec_t rec);
    string text = "";
    for (int p = 0; p < 64; p++)
      if (ipr_rec_cancelled(rec, p)) text = {text, text == "" ? "" : " ", $sformatf("%0d", p)};
    return text;
  endfunction

  function automatic void expect_detection(ipr_tb_occ occ, int fo, int preamble, real delay = -1.0);
    occ.detect_fo.push_back(fo);
    occ.detect_pre.push_back(preamble);
    occ.detect_delay.push_back(delay);
  endfunction

  function automatic void add_ue(input int unsigned desc[256], input int fo, input int preamble,
                                 input real delay, input real power, input int mask);
    if (ipr_gen_add_ue(desc, fo, preamble, delay, power, 0.0, 1, mask) < 0)
      fail($sformatf("testbench: UE for preamble %0d not added", preamble));
  endfunction

  // pushed and published but never read by the block, so it gets no record
  task automatic push_unread(input int unsigned desc[256]);
    longint unsigned addr = DESC_BASE + longint'(desc_prod % (1 << desc_log2)) * ENTRY_BYTES;
    for (int w = 0; w < 256; w++) mem.write32(addr + 4 * w, desc[w]);
    desc_prod++;
  endtask

  // rst_n with the memory in mid-traffic, then a read in the first cycle out of reset
  task automatic hard_reset(int cycles = 20);
    bit [31:0] data;
    bit [1:0] resp;
    @(posedge clk);
    rst_n <= 1'b0;
    mem_rst_n <= 1'b0;
    locked = 0;
    consumer_on = 0;
    reset_epoch++;
    repeat (cycles) @(posedge clk);
    mirror_reset();
    forget_outstanding();
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    axil.read(REG_ID, data, resp, 1);
    if (data != ID_VALUE || resp != 2'b00)
      fail($sformatf("first read after reset gave %h resp %0d", data, resp));
  endtask

  // soft reset, wait for IDLE, release and read in the first cycle after release
  task automatic soft_reset(int hold_cycles = 2000);
    int unsigned status;
    bit [31:0] data;
    bit [1:0] resp;
    longint start;
    consumer_on = 0;
    while (consumer_busy) @(posedge clk);
    soft_held = 1;
    locked = 0;
    wr(REG_CTRL, 32'(enable_bit) | (1 << CTRL_SOFT_RESET));
    start = cycle;
    do begin
      rd(REG_STATUS, status);
    end while (!status[ST_IDLE] && cycle - start < 200_000);
    if (!status[ST_IDLE]) fail("STATUS.IDLE not set after the soft reset");
    wait_cycles(8);
    forget_outstanding();
    expect_reg(REG_DESC_PROD, 0, 32'hFFFF, "DESC_PROD in soft reset");
    expect_reg(REG_DESC_CONS, 0, 32'hFFFF, "DESC_CONS in soft reset");
    expect_reg(REG_RPT_PROD, 0, 32'hFFFF, "RPT_PROD in soft reset");
    expect_reg(REG_RPT_CONS, 0, 32'hFFFF, "RPT_CONS in soft reset");
    wait_cycles(hold_cycles);
    enable_bit = 0;
    wr(REG_CTRL, 0);
    soft_held = 0;
    axil.read(REG_STATUS, data, resp, 1);
    if (resp != 2'b00 || data[ST_IDLE])
      fail($sformatf("first read after the soft reset gave %h resp %0d", data, resp));
  endtask

  // the counter relocks at the first strobe after a reset
  task automatic wait_lock();
    int unsigned status;
    int k = rx.slot_of_cycle(cycle) + 1;
    wait_until(rx.slot_cycle[k] + 2000);
    rd(REG_STATUS, status);
    if (!status[ST_LOCKED]) fail("counter not locked after a strobe");
  endtask

  // damage and time jumps
  function automatic void add_damage(int mask, int t_lo, int t_hi, bit maybe = 0);
    damage_mask.push_back(mask);
    damage_lo.push_back(t_lo);
    damage_hi.push_back(t_hi);
    damage_maybe.push_back(maybe);
  endfunction

  // an occasion that meets only a possible damage interval may be reported either way
  function automatic bit damaged(ipr_tb_occ occ, bit maybe = 0);
    for (int i = 0; i < damage_mask.size(); i++) begin
      int a = occ.arm;
      int b = occ.last + occ.support;
      if ((damage_mask[i] & occ.smask) == 0 || damage_maybe[i] != maybe) continue;
      if (ipr_time_diff(b, damage_lo[i]) >= 0 && ipr_time_diff(damage_hi[i], a) >= 0) begin
        if (ipr_time_diff(b, damage_lo[i]) < 256 || ipr_time_diff(damage_hi[i], a) < 256)
          fail($sformatf("testbench: occasion %0d touches a damage interval at its edge",
                         occ.dindex));
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void cancel_unarmed(longint c);
    jump_cycle = c;
    foreach (occs[i]) begin
      if (occs[i].reason == R_ACCEPT && occs[i].arm_cycle > c) begin
        if (occs[i].arm_cycle - c < 1024)
          fail($sformatf("testbench: occasion %0d arms too close to the jump", occs[i].dindex));
        occs[i].jumped = 1;
      end
    end
  endfunction

  // the model takes the new labels at the strobe, between the pushes on either side of it
  longint relabel_cycle = -1;
  int relabel_old = 0;
  int relabel_new = 0;

  function automatic void relabel_at(longint c, int old_time, int new_time);
    if (relabel_cycle >= 0) fail("testbench: second time jump before the first one took place");
    relabel_cycle = c;
    relabel_old = old_time;
    relabel_new = new_time;
  endfunction

  always @(posedge clk) begin
    if (relabel_cycle >= 0 && cycle >= relabel_cycle) begin
      ipr_model_relabel(relabel_old, relabel_new);
      ipr_model_time_jump();
      $display("[%0d] model relabel %0d to %0d", cycle, relabel_old, relabel_new);
      relabel_cycle = -1;
    end
  end

  // strobe k and later announce frame sfn, slot slot on the period
  function automatic void jump_labels(int k, int sfn, int slot);
    int old_time = rx.slot_time(k);
    cancel_unarmed(rx.slot_cycle[k]);
    rx.jump_from(k, sfn, slot);
    relabel_at(rx.slot_cycle[k], old_time, rx.slot_time(k));
  endfunction

  // strobe k and later move by delta clocks, a multiple of four; every stream is damaged
  // from the strobe to its first sample of the slot, in the old labels and in the new, and
  // may stay damaged up to its first sample of the slot after
  function automatic void strobe_off(int k, int delta);
    longint c = rx.slot_cycle[k] + delta;
    int new_time = rx.slot_time(k);
    int old_time = ipr_time(rx.plan_sfn[k], rx.plan_slot[k] * SLOT_SAMPLES + delta / 4);
    if (delta % 4 != 0) fail("testbench: strobe moved by a fraction of a sample");
    cancel_unarmed(c);
    rx.shift_from(k, delta);
    relabel_at(c, old_time, new_time);
    add_damage(8'hFF, old_time - 64, old_time + 128);
    add_damage(8'hFF, new_time - 64, new_time + 128);
    add_damage(8'hFF, new_time - 64, rx.slot_time(k + 1) + 128, 1);
  endfunction

  // first-of-slot sample of slot k on the streams of mask, rounds late (above zero) or early;
  // the stream is damaged from the start of the last slot that it passed to the round of the slip
  function automatic void slip_damage(int mask, int k, int rounds);
    if (rounds > 0) add_damage(mask, rx.slot_time(k - 1), rx.slot_time(k));
    else add_damage(mask, rx.slot_time(k - 1), rx.slot_time(k) + rounds);
  endfunction

  // alpha, beta and gamma active at an arm point
  function automatic void ab_at(longint c, output int alpha, output int beta, output int gamma);
    alpha = ab_alpha[0];
    beta = ab_beta[0];
    gamma = ab_gamma[0];
    for (int i = 0; i < ab_cycle.size(); i++) begin
      if (ab_cycle[i] <= c) begin
        alpha = ab_alpha[i];
        beta = ab_beta[i];
        gamma = ab_gamma[i];
      end
      if (i > 0 && ab_cycle[i] - c < 512 && c - ab_cycle[i] < 512)
        fail("testbench: arm point too close to a strobe that changes alpha, beta or gamma");
    end
  endfunction

  function automatic int expected_reason(ipr_tb_occ occ);
    if (occ.reason != R_ACCEPT) return occ.reason;
    if (occ.jumped) return R_TIMEJUMP;
    if (damaged(occ) || occ.stream_taken) return R_STREAM;
    return R_ACCEPT;
  endfunction

  function automatic void compute(ipr_tb_occ occ);
    int reason = expected_reason(occ);
    int n;
    if (reason == R_ACCEPT) begin
      int alpha;
      int beta;
      int gamma;
      ab_at(occ.arm_cycle, alpha, beta, gamma);
      ipr_model_set_active(occ.toffset, occ.limit_short, occ.limit_long, occ.fabric);
      n = ipr_model_run_gamma(occ.desc, occ.dindex, alpha, beta, gamma, MODE_FIXED, occ.recs);
      ipr_model_set_active(act_offset, act_short, act_long, act_fabric);
    end else begin
      n = ipr_model_error_records(occ.desc, occ.dindex, reason, occ.recs);
    end
    if (n != occ.fdm) fail($sformatf("model gave %0d records for occasion %0d", n, occ.dindex));
    occ.computed = 1;
  endfunction

  // scoreboard
  function automatic int unsigned word_of(ipr_tb_write e, int w);
    return e.beats[w/4][32*(w%4)+:32];
  endfunction

  function automatic void check_record(ipr_tb_write e);
    longint unsigned slot_addr;
    ipr_tb_occ occ;
    int fo;
    int bad = 0;
    int unsigned got[136];
    int reason;

    slot_addr = RPT_BASE + longint'(rec_number % (1 << rpt_log2)) * ENTRY_BYTES;
    records_total++;
    last_b_cycle = e.b_cycle;
    if (e.addr != slot_addr || e.len != REC_BEATS - 1 || !e.strb_full)
      fail($sformatf("record %0d written at %h len %0d full strobes %0d, expected at %h",
                     rec_number, e.addr, e.len, e.strb_full, slot_addr));
    if (rec_number - cons_issued >= (1 << rpt_log2))
      fail($sformatf("record %0d written into a full ring (consumer at %0d)", rec_number,
                     cons_issued));
    rec_number++;
    if (e.beats.size() != REC_BEATS) return;
    for (int w = 0; w < 136; w++) got[w] = word_of(e, w);

    if (expect_occ.size() == 0) begin
      fail($sformatf("extra record: dindex %0d fo %0d status %0d reason %0d", got[1] >> 16,
                     (got[0] >> 8) & 7, got[0] & 15, (got[0] >> 4) & 15));
      return;
    end
    occ = expect_occ.pop_front();
    fo = expect_fo.pop_front();
    if (!occ.computed) compute(occ);
    reason = (got[0] >> 4) & 15;

    // a stall may drop any occasion, and then all its records
    if (occ.drop_ok && reason == R_DROPPED && (got[0] & 15) == 1) begin
      int unsigned drop_recs[1088];
      void'(ipr_model_error_records(occ.desc, occ.dindex, R_DROPPED, drop_recs));
      if (fo > 0 && occ.dropped_seen == 0) fail($sformatf("occasion %0d dropped in part", occ.dindex));
      occ.dropped_seen++;
      for (int w = 0; w < 136; w++) if (got[w] != drop_recs[136*fo+w]) bad++;
      if (bad != 0) fail($sformatf("DROPPED record of occasion %0d fo %0d differs", occ.dindex, fo));
      compared++;
      return;
    end
    if (occ.dropped_seen != 0) fail($sformatf("occasion %0d dropped in part", occ.dindex));

    // a possible damage decides at the first record, and the others must follow it
    if (fo == 0 && reason == R_STREAM && (got[0] & 15) == 1 && expected_reason(occ) == R_ACCEPT &&
        damaged(occ, 1)) begin
      occ.stream_taken = 1;
      void'(ipr_model_error_records(occ.desc, occ.dindex, R_STREAM, occ.recs));
    end

    for (int w = 0; w < 136; w++) begin
      if (got[w] != occ.recs[136*fo+w]) begin
        if (bad < 6)
          $display("  d%0d fo%0d word %0d: got %h expected %h", occ.dindex, fo, w, got[w],
                   occ.recs[136*fo+w]);
        bad++;
      end
    end
    compared++;
    if ((got[0] & 15) == 0) begin
      valid_records++;
      detections += (got[0] >> 16) & 'h7F;
    end
    if (bad != 0 && ipr_desc_field(occ.desc, "K") != 0) begin
      rec_t expected;
      model_record(occ, fo, expected);
      $display({"  d%0d fo%0d K %0d: CANCELLED got {%s} expected {%s}, NOISE1 got %h ",
                "expected %h, EXP1 got %0d expected %0d"}, occ.dindex, fo,
               ipr_desc_field(occ.desc, "K"), cancelled_text(got), cancelled_text(expected),
               got[6], expected[6], $signed(got[7][7:0]), $signed(expected[7][7:0]));
    end
    if (bad != 0)
      fail($sformatf("record of occasion %0d fo %0d (expected %s) differs in %0d words",
                     occ.dindex, fo, reason_name(expected_reason(occ)), bad));

    // clean preambles are detected at their own index and delay
    if (expected_reason(occ) == R_ACCEPT) begin
      int wanted[$];
      real wanted_delay[$];
      int ndet = (got[0] >> 16) & 'h7F;
      if (occ.single_pre[fo] >= 0) begin
        wanted.push_back(occ.single_pre[fo]);
        wanted_delay.push_back(occ.single_delay[fo]);
      end
      foreach (occ.detect_fo[i]) begin
        if (occ.detect_fo[i] != fo) continue;
        wanted.push_back(occ.detect_pre[i]);
        wanted_delay.push_back(occ.detect_delay[i]);
      end
      if (occ.no_detection && ndet != 0)
        fail($sformatf("occasion %0d fo %0d: NDET %0d where nothing is detectable", occ.dindex, fo,
                       ndet));
      if (wanted.size() != 0) begin
        for (int p = 0; p < 64; p++) begin
          bit det = got[8+2*p][0];
          bit listed = 0;
          foreach (wanted[i]) if (wanted[i] == p) listed = 1;
          if (listed ? !det : det && !occ.others_ok)
            fail($sformatf("occasion %0d fo %0d: preamble %0d detection %0d", occ.dindex, fo, p,
                           det));
        end
        if (occ.others_ok ? ndet < wanted.size() : ndet != wanted.size())
          fail($sformatf("occasion %0d fo %0d: NDET %0d", occ.dindex, fo, ndet));
        foreach (wanted[i]) begin
          real measured = real'(got[8+2*wanted[i]] >> 8) / 16.0;
          if (wanted_delay[i] < 0.0) continue;
          if (measured - wanted_delay[i] > occ.delay_tol || wanted_delay[i] - measured > occ.delay_tol)
            fail($sformatf("occasion %0d fo %0d: preamble %0d delay %0.2f samples, UE sent at %0.2f",
                           occ.dindex, fo, wanted[i], measured, wanted_delay[i]));
        end
      end
    end

    // latency bound from the last kept sample
    if (occ.reason == R_ACCEPT && !occ.jumped && !occ.no_bound) begin
      longint lat = e.b_cycle - occ.last_cycle;
      if (lat > occ.bound)
        fail($sformatf("occasion %0d fo %0d: response %0d clocks after the last sample, bound %0d",
                       occ.dindex, fo, lat, occ.bound));
      if (occ.long_class && lat > worst_long) worst_long = int'(lat);
      if (!occ.long_class && lat > worst_short) worst_short = int'(lat);
    end
  endfunction

  always @(posedge clk) begin
    if (mem_rst_n) begin
      while (next_log < mem.log.size()) begin
        check_record(mem.log[next_log]);
        next_log++;
      end
    end
  end

  // software consumer of the report ring
  task automatic consume();
    forever begin
      int unsigned prod;
      wait_cycles(consumer_period);
      consumer_busy = consumer_on;
      if (consumer_on && rst_n) begin
        rd(REG_RPT_PROD, prod);
        if (consumer_on && rst_n && (prod & 'hFFFF) != (rpt_cons & 'hFFFF)) begin
          int pending = int'((prod - rpt_cons) & 'hFFFF);
          if (pending > (1 << rpt_log2)) fail($sformatf("RPT_PROD %0d runs ahead of RPT_CONS %0d", prod, rpt_cons));
          rpt_cons = (rpt_cons + pending) & 'hFFFF;
          cons_issued = rpt_cons;
          wr(REG_RPT_CONS, rpt_cons);
        end
      end
      consumer_busy = 0;
    end
  endtask

  initial consume();

  // end of test
  task automatic drain(longint limit = 3_000_000);
    longint start = cycle;
    while (expect_occ.size() != 0 && cycle - start < limit) @(posedge clk);
    if (expect_occ.size() != 0)
      fail($sformatf("%0d records outstanding, next occasion %0d fo %0d", expect_occ.size(),
                     expect_occ[0].dindex, expect_fo[0]));
    wait_cycles(4000);
  endtask

  task automatic check_counter(bit [11:0] addr, int unsigned value, string name);
    expect_reg(addr, value, '1, name);
  endtask

  function automatic void report_end();
    if (mem.protocol_errors != 0) fail("memory model saw protocol errors");
    if (axil.timeouts != 0) fail("register accesses timed out");
    if (worst_short > 0) $display("MEASURE worst_short_latency %0d clocks", worst_short);
    if (worst_long > 0) $display("MEASURE worst_long_latency %0d clocks", worst_long);
    $display("%s: %0d records compared, %0d valid with %0d detections, %0d errors", test_name,
             compared, valid_records, detections, errors);
    if (compared > 0 && errors == 0) $display("TEST PASSED");
    else begin
      if (compared == 0) $error("no record was compared");
      $display("TEST FAILED");
    end
    $finish;
  endfunction

  task automatic finish();
    drain();
    report_end();
  endtask

endmodule
