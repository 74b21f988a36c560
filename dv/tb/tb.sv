// =============================================================================
// tb.sv : top-level testbench of sch_top
// =============================================================================

module tb #(
    parameter int    SCH_HAS_10BIT = 1,
    parameter int    SCH_HAS_BP    = 1,
    parameter string TEST          = "regs",
    parameter string IMAGES        = "build/tb/images",
    parameter int    MODES         = 31,
    parameter int    RESET_CLOCKS  = 4
);

  import sch_tb_regs_pkg::*;
  import sch_tb_dpi_pkg::*;

  localparam int ClockHalf = 5;
  localparam int PollCycles = 16;
  localparam int CfgCheckClocks = 8;

  // ===========================================================================
  // Ports of the design
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  logic         irq;

  logic [119:0] s_axis_tdata;
  logic [  1:0] s_axis_tuser;
  logic         s_axis_tvalid;
  logic         s_axis_tready;

  logic [119:0] m_axis_tdata;
  logic [  1:0] m_axis_tuser;
  logic         m_axis_tvalid;
  logic         m_axis_tready;

  logic [  3:0] m_axi_awid;
  logic [ 31:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 31:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;

  sch_top #(
      .SCH_HAS_10BIT(SCH_HAS_10BIT),
      .SCH_HAS_BP   (SCH_HAS_BP)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .irq          (irq),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr)
  );

  bind sch_top sch_tb_port_chk u_tb_port_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .irq          (irq),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rready (m_axi_rready),
      .psel         (psel),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr)
  );

  // ===========================================================================
  // Clock, cycle count and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #ClockHalf clk = !clk;
  end

  int unsigned cycle = 0;
  int unsigned cycle_limit = 200_000;
  string       waiting_for = "the test to start";

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= cycle_limit) begin
      tb_fail($sformatf("watchdog: %0d cycles passed while waiting for %s", cycle, waiting_for));
      finish_test();
    end
  end

  // ===========================================================================
  // Stream and memory models, called every clock
  // ===========================================================================

  always @(posedge clk) begin : models
    bit         aw_ready;
    bit         w_ready;
    bit         b_valid;
    int         b_id;
    int         b_resp;
    bit         ar_ready;
    bit         r_valid;
    int         r_id;
    bit [127:0] r_data;
    int         r_resp;
    bit         r_last;
    bit         src_valid;
    bit [119:0] src_data;
    int         src_user;
    bit         panel_ready;

    tb_axi_tick(!rst_n, m_axi_awvalid, int'(m_axi_awid), int'(m_axi_awaddr), int'(m_axi_awlen),
                int'(m_axi_awsize), int'(m_axi_awburst), m_axi_wvalid, m_axi_wdata,
                int'(m_axi_wstrb), m_axi_wlast, m_axi_bready, m_axi_arvalid, int'(m_axi_arid),
                int'(m_axi_araddr), int'(m_axi_arlen), int'(m_axi_arsize), int'(m_axi_arburst),
                m_axi_rready, aw_ready, w_ready, b_valid, b_id, b_resp, ar_ready, r_valid, r_id,
                r_data, r_resp, r_last);
    tb_src_tick(!rst_n, s_axis_tready, src_valid, src_data, src_user);
    tb_panel_tick(!rst_n, m_axis_tvalid, m_axis_tdata, int'(m_axis_tuser), panel_ready);

    m_axi_awready <= aw_ready;
    m_axi_wready  <= w_ready;
    m_axi_bvalid  <= b_valid;
    m_axi_bid     <= 4'(b_id);
    m_axi_bresp   <= 2'(b_resp);
    m_axi_arready <= ar_ready;
    m_axi_rvalid  <= r_valid;
    m_axi_rid     <= 4'(r_id);
    m_axi_rdata   <= r_data;
    m_axi_rresp   <= 2'(r_resp);
    m_axi_rlast   <= r_last;
    s_axis_tvalid <= src_valid;
    s_axis_tdata  <= src_data;
    s_axis_tuser  <= 2'(src_user);
    m_axis_tready <= panel_ready;
  end

  // ===========================================================================
  // Reconstruction monitors
  // ===========================================================================

  // Nothing in a synthesized netlist reads the reconstruction interfaces, so
  // synthesis removes them. A netlist run checks slices and pixels only.
`ifdef SCH_TB_NETLIST
  localparam bit RecMonitors = 1'b0;
`else
  localparam bit RecMonitors = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(dut.enc_rec.valid)) tb_fail("enc_rec.valid is unknown");
      else if (dut.enc_rec.valid)
        tb_rec(0, int'(dut.enc_rec.tag.slice), int'(dut.enc_rec.tag.n), int'(dut.enc_rec.mode),
               int'(dut.enc_rec.qp), dut.enc_rec.pix);
      if ($isunknown(dut.dec_rec.valid)) tb_fail("dec_rec.valid is unknown");
      else if (dut.dec_rec.valid)
        tb_rec(1, int'(dut.dec_rec.tag.slice), int'(dut.dec_rec.tag.n), int'(dut.dec_rec.mode),
               int'(dut.dec_rec.qp), dut.dec_rec.pix);
    end
  end
`endif

  // ===========================================================================
  // APB driver
  // ===========================================================================

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // Every access runs in one driver process, so the tasks that callers
  // inline stay small. Each access must complete without wait states, and
  // prdata must be zero unless a mapped register is read.
  event        apb_start;
  event        apb_finish;
  bit          apb_write_request;
  logic [11:0] apb_address;
  logic [31:0] apb_data;
  logic [ 3:0] apb_strobe;
  logic [31:0] apb_read_data;
  logic        apb_error;

  always begin : apb_driver
    int waits;
    @(apb_start);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= apb_write_request;
    paddr   <= apb_address;
    pwdata  <= apb_write_request ? apb_data : $urandom();
    pstrb   <= apb_write_request ? apb_strobe : 4'h0;
    pprot   <= 3'($urandom());
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    @(posedge clk);
    while (pready !== 1'b1) begin
      waits++;
      @(posedge clk);
    end
    apb_read_data = prdata;
    apb_error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    tb_count_register();
    if (waits != 0)
      tb_fail($sformatf("APB access to 0x%03h took %0d wait states", apb_address, waits));
    if (apb_error !== !reg_mapped(apb_address))
      tb_fail($sformatf("APB access to 0x%03h: pslverr %b", apb_address, apb_error));
    if ((apb_write_request || !reg_mapped(apb_address)) && apb_read_data !== '0)
      tb_fail($sformatf(
              "APB %s of 0x%03h: prdata 0x%08h, expected zero",
              apb_write_request ? "write" : "read",
              apb_address,
              apb_read_data
              ));
    ->apb_finish;
  end

  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    apb_write_request = write;
    apb_address = address;
    apb_data = data;
    apb_strobe = strobe;
    ->apb_start;
    @(apb_finish);
    read_data = apb_read_data;
    error = apb_error;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    logic        unused_error;
    apb_access(1'b1, address, data, strobe, unused_data, unused_error);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic unused_error;
    apb_access(1'b0, address, '0, 4'h0, data, unused_error);
  endtask

  function automatic bit expect_equal(string what, logic [31:0] got, logic [31:0] want);
    tb_count_register();
    if (got !== want) begin
      tb_fail($sformatf("%s: 0x%08h, expected 0x%08h", what, got, want));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void expect_true(string what, bit condition);
    tb_count_register();
    if (!condition) tb_fail(what);
  endfunction

  task automatic expect_register(input logic [11:0] address, input logic [31:0] want,
                                 input logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(address, data);
    void'(expect_equal($sformatf("register 0x%03h", address), data & mask, want & mask));
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  logic [31:0] ctrl_value = '0;

  task automatic set_ctrl(input bit encode, input bit decode, input bit partial);
    ctrl_value = {29'h0, partial, decode, encode};
    apb_write(RegCtrl, ctrl_value);
  endtask

  task automatic commit();
    apb_write(RegCtrl, ctrl_value | (32'h1 << CtrlCommit));
  endtask

  // Writes the format set and window, and tells the models.
  task automatic configure(input tb_cfg_t cfg);
    apb_write(RegFrameSize, frame_size_word(cfg));
    apb_write(RegSliceSize, slice_size_word(cfg));
    apb_write(RegFormat, format_word(cfg));
    apb_write(RegFmBase, cfg.fm_base);
    apb_write(RegWinCol, win_col_word(cfg));
    apb_write(RegWinRow, win_row_word(cfg));
    if (ctrl_value[CtrlPartial] != cfg.partial)
      set_ctrl(ctrl_value[CtrlEncEn], ctrl_value[CtrlDecEn], cfg.partial);
    tell_models(cfg);
    wait_cycles(CfgCheckClocks);
  endtask

  function automatic void tell_models(tb_cfg_t cfg);
    tb_cfg(cfg.frame_w, cfg.frame_h, cfg.slice_w, cfg.slice_h, int'(cfg.depth10), cfg.bpp,
           cfg.qp_init, int'(cfg.fm_base), int'(cfg.partial), cfg.col0, cfg.col1, cfg.row0,
           cfg.row1);
  endfunction

  // Writes entry index of QP_TABLE and tells the models.
  task automatic write_qp_entry(input int index, input logic [31:0] word);
    apb_write(RegQpTable + 12'(4 * index), word);
    tb_cfg_qp_entry(index, int'($signed(word[15:0])), int'(word[20:16]));
  endtask

  task automatic read_irq(output logic [31:0] status);
    apb_read(RegIrqStatus, status);
  endtask

  task automatic clear_irq(input logic [31:0] bits = IrqAll);
    apb_write(RegIrqStatus, bits);
  endtask

  // Polls IRQ_STATUS until every bit of mask is set.
  task automatic wait_irq(input logic [31:0] mask, input string what, input int limit = 400_000,
                          output logic [31:0] status);
    int start;
    start = cycle;
    waiting_for = what;
    forever begin
      read_irq(status);
      if ((status & mask) == mask) break;
      // A missed event leaves nothing sensible to check after it.
      if (cycle - start > limit) begin
        tb_fail($sformatf("%s: IRQ_STATUS 0x%08h after %0d cycles", what, status, limit));
        finish_test();
      end
      repeat (PollCycles) @(posedge clk);
    end
    waiting_for = "the test";
  endtask

  task automatic wait_status_clear(input int bit_index, input string what,
                                   input int limit = 400_000);
    logic [31:0] status;
    int          start;
    start = cycle;
    waiting_for = what;
    forever begin
      apb_read(RegStatus, status);
      if (!status[bit_index]) break;
      if (cycle - start > limit) begin
        tb_fail($sformatf("%s: STATUS 0x%08h after %0d cycles", what, status, limit));
        finish_test();
      end
      repeat (PollCycles) @(posedge clk);
    end
    waiting_for = "the test";
  endtask

  task automatic wait_cycles(input int amount);
    repeat (amount) @(posedge clk);
  endtask

  task automatic wait_panel_frames(input int amount, input string what);
    waiting_for = what;
    while (tb_panel_frames() < amount) @(posedge clk);
    waiting_for = "the test";
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Every control output must be known on the first clock after reset, even
  // when the block started with every register and memory unknown.
  function automatic logic [9:0] control_outputs();
    return {
      s_axis_tready,
      m_axis_tvalid,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_bready,
      m_axi_arvalid,
      m_axi_rready,
      pready,
      pslverr,
      irq
    };
  endfunction

  task automatic check_known_after_reset();
    logic [9:0] control;
    control = control_outputs();
    tb_count_register();
    // Nothing after an unknown handshake can be judged, so the test ends.
    if ($isunknown(control)) begin
      tb_fail($sformatf("control outputs %b on the first clock after reset", control));
      finish_test();
    end
    tb_note($sformatf("control outputs %b on the first clock after reset", control));
  endtask

`ifdef SCH_TB_NETLIST
  initial begin
    #(ClockHalf - 1);
    tb_note($sformatf("control outputs %b before the first clock", control_outputs()));
  end
`endif

  task automatic reset_block(input int cycles = 4);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    tb_reset_models();
    ctrl_value = '0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Test end
  // ===========================================================================

  // A run can name its scenario with +test=NAME, so that one build of the
  // testbench serves every scenario.
  string test_name = TEST;

  task automatic finish_test();
    int errors;
    errors = tb_report();
    if (errors == 0) begin
      $display("PASS tb %s: %0d cycles", test_name, cycle);
      $finish;
    end else begin
      $display("FAIL tb %s: %0d errors", test_name, errors);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  `include "sch_tb_tests.svh"

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    tb_start(seed, SCH_HAS_10BIT, SCH_HAS_BP, IMAGES);
    tb_set_mode_mask(MODES);
    $display("START tb %s: seed %0d, SCH_HAS_10BIT %0d, SCH_HAS_BP %0d, modes 0x%02h", test_name,
             seed, SCH_HAS_10BIT, SCH_HAS_BP, MODES);
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    tb_reset_models();
    rst_n <= 1'b1;
    @(posedge clk);
`ifdef SCH_TB_NETLIST
    check_known_after_reset();
`endif
    run_test();
    finish_test();
  end

endmodule
