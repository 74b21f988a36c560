// =============================================================================
// sch_tb_tests.svh : test sequences of the top-level testbench
// =============================================================================

// Included inside module tb, whose ports, models and tasks it uses.

// =============================================================================
// Common flows
// =============================================================================

int enc_count = 0;
int dec_base = 0;
int enc_limit = 400_000;

// Smallest SLICE_H of the slice format's table for a width and rate
function automatic int min_slice_h(int slice_w, int bpp);
  case (bpp)
    6: return slice_w <= 80 ? 6 : (slice_w <= 160 ? 4 : 2);
    8: return slice_w <= 64 ? 6 : (slice_w <= 136 ? 4 : 2);
    default: return slice_w <= 88 ? 4 : 2;
  endcase
endfunction

function automatic int qp_max(tb_cfg_t cfg);
  return cfg.depth10 ? 19 : 15;
endfunction

task automatic enable_encoder();
  if (!ctrl_value[CtrlEncEn]) set_ctrl(1'b1, ctrl_value[CtrlDecEn], ctrl_value[CtrlPartial]);
endtask

// Memory, reconstruction and ENC_FRAMES after a frame has completed
task automatic check_encoded(input int id);
  void'(tb_check_memory(id));
  if (RecMonitors)
    expect_true($sformatf("frame %0d: every block of the frame was reconstructed", id),
                tb_enc_pending() == 0);
  enc_count++;
  expect_register(RegEncFrames, enc_count);
endtask

// Sends one frame with the programmed format and checks the result.
task automatic encode(input string image, input int fault, input int arg0, input int arg1,
                      output int id);
  logic [31:0] status;
  clear_irq(32'h1 << IrqEncDone);
  id = tb_src_frame(image, int'($urandom()), fault, arg0, arg1, 0);
  enable_encoder();
  wait_irq(32'h1 << IrqEncDone, $sformatf("ENC_DONE of frame %0d (%s)", id, image), enc_limit,
           status);
  check_encoded(id);
  if (tb_src_pending() == 0) expect_register(RegStatus, 32'h0, 32'h1 << StatusEncBusy);
endtask

task automatic encode_image(input string image);
  int id;
  encode(image, FaultNone, 0, 0, id);
endtask

// Starts the decoder for the given number of frames of the committed format,
// which the working configuration must hold, and checks what it produced.
task automatic decode_expected(input int frames, input int flags);
  int          start;
  logic [31:0] status;
  clear_irq((32'h1 << IrqDecDone) | (32'h1 << IrqParseOverrun) | (32'h1 << IrqBpUnsupported));
  start = tb_panel_frames();
  set_ctrl(ctrl_value[CtrlEncEn], 1'b1, ctrl_value[CtrlPartial]);
  waiting_for = "the decoder to start its last frame";
  while (!(tb_panel_frames() >= start + frames - 1 && tb_panel_busy()) &&
         tb_panel_frames() < start + frames)
    @(posedge clk);
  set_ctrl(ctrl_value[CtrlEncEn], 1'b0, ctrl_value[CtrlPartial]);
  wait_panel_frames(start + frames, "decoded frames");
  wait_status_clear(StatusDecBusy, "DEC_BUSY to clear");
  expect_true($sformatf("decoder output %0d frames, expected %0d", tb_panel_frames() - start, frames
              ), tb_panel_frames() == start + frames);
  read_irq(status);
  expect_true("DEC_DONE is set", status[IrqDecDone]);
  expect_true($sformatf("PARSE_OVERRUN is %0d, model %0d", status[IrqParseOverrun], flags & 1),
              status[IrqParseOverrun] == flags[0]);
  expect_true($sformatf("BP_UNSUPPORTED is %0d, model %0d", status[IrqBpUnsupported], flags >> 1 & 1
              ), status[IrqBpUnsupported] == flags[1]);
  expect_register(RegDecFrames, tb_panel_frames() - dec_base);
  if (RecMonitors)
    expect_true(
        $sformatf(
        "decoder reconstructed %0d frames, output %0d", tb_dec_rec_frames(), tb_panel_frames()),
        tb_dec_rec_frames() == tb_panel_frames());
endtask

task automatic decode(input int frames);
  decode_expected(frames, tb_dec_expect(1));
endtask

task automatic encode_decode(input tb_cfg_t cfg, input string image);
  configure(cfg);
  encode_image(image);
  decode(1);
endtask

task automatic restart();
  reset_block();
  enc_count = 0;
  dec_base  = tb_panel_frames();
endtask

// =============================================================================
// Registers
// =============================================================================

task automatic check_reset_values();
  logic [31:0] data;
  for (int address = 0; address < 'h100; address += 4) begin
    apb_read(12'(address), data);
    if (reg_mapped(12'(address)))
      void'(expect_equal(
          $sformatf(
              "reset value of 0x%03h", address
          ),
          data,
          reg_reset(
              12'(address), SCH_HAS_10BIT != 0, SCH_HAS_BP != 0)
      ));
  end
  expect_true("irq is low after reset", irq === 1'b0);
endtask

task automatic test_regs();
  logic [11:0] address;
  logic [31:0] value;
  logic [31:0] data;
  logic [31:0] mask;
  logic [11:0] writable[$];

  check_reset_values();

  // Read-write fields
  writable = '{
      RegFrameSize,
      RegSliceSize,
      RegFormat,
      RegFmBase,
      RegWinCol,
      RegWinRow,
      RegIrqEnable
  };
  for (int index = 0; index < QpTableEntries; index++)
    writable.push_back(RegQpTable + 12'(4 * index));
  for (int index = 0; index < LambdaEntries; index++)
    writable.push_back(RegLambda + 12'(4 * index));
  for (int round = 0; round < 3; round++)
    foreach (writable[index]) begin
      address = writable[index];
      mask = reg_rw_mask(address);
      value = round == 0 ? mask : (round == 1 ? '0 : $urandom());
      apb_write(address, value);
      apb_read(address, data);
      void'(expect_equal(
          $sformatf("0x%03h after writing 0x%08h", address, value), data & mask, value & mask
      ));
    end
  foreach (writable[index])
    apb_write(writable[index], reg_reset(writable[index], SCH_HAS_10BIT != 0, SCH_HAS_BP != 0));

  // Byte strobes
  apb_write(RegLambda, 32'h0012_3456);
  apb_write(RegLambda, 32'hFFAB_CDEF, 4'b0010);
  expect_register(RegLambda, 32'h0012_CD56);
  apb_write(RegFmBase, 32'h1234_5670);
  apb_write(RegFmBase, 32'hABCD_EF00, 4'b1001);
  expect_register(RegFmBase, 32'hAB34_5600);
  apb_write(RegFmBase, '0);
  apb_write(RegLambda, reg_reset(RegLambda, 1'b1, 1'b1));

  // Address bits 1:0 are ignored.
  for (int low = 1; low < 4; low++) expect_register(RegId | 12'(low), IdValue);

  // Read-only registers keep their values.
  apb_write(RegId, '0);
  apb_write(RegBuild, '0);
  apb_write(RegEncFrames, 32'h55);
  apb_write(RegDecFrames, 32'h55);
  expect_register(RegId, IdValue);
  expect_register(RegBuild, reg_reset(RegBuild, SCH_HAS_10BIT != 0, SCH_HAS_BP != 0));
  expect_register(RegEncFrames, '0);
  expect_register(RegDecFrames, '0);

  // Unmapped addresses answer with pslverr, checked inside the access.
  apb_read(12'h03C, data);
  apb_write(12'h03C, '1);
  apb_read(12'h0D0, data);
  apb_read(12'hFFC, data);
  apb_write(12'h800, '1);

  // CTRL: PARTIAL reads back, COMMIT reads zero
  apb_write(RegCtrl, 32'h1 << CtrlPartial);
  expect_register(RegCtrl, 32'h1 << CtrlPartial);
  apb_write(RegCtrl, 32'h0);
  expect_register(RegCtrl, 32'h0);

  // CFG_OK follows the registers as they stand, after the check that each
  // write starts. COMMIT waits for the check and an illegal set is refused.
  apb_write(RegSliceSize, {4'h0, 12'd4, 4'h0, 12'd64});
  wait_cycles(CfgCheckClocks);
  expect_register(RegStatus, 32'h0, 32'h1 << StatusCfgOk);
  apb_write(RegIrqEnable, 32'h1 << IrqCfgRefused);
  commit();
  wait_cycles(CfgCheckClocks);
  expect_register(RegIrqStatus, 32'h1 << IrqCfgRefused);
  expect_true("irq is high with CFG_REFUSED enabled", irq === 1'b1);
  apb_write(RegIrqStatus, 32'h0);
  expect_register(RegIrqStatus, 32'h1 << IrqCfgRefused);
  clear_irq(32'h1 << IrqCfgRefused);
  expect_register(RegIrqStatus, 32'h0);
  wait_cycles(1);
  expect_true("irq is low after the clear", irq === 1'b0);
  apb_write(RegSliceSize, reg_reset(RegSliceSize, 1'b1, 1'b1));
  expect_register(RegStatus, 32'h0, 32'h1 << StatusCfgOk);
  wait_cycles(CfgCheckClocks);
  expect_register(RegStatus, 32'h1 << StatusCfgOk);
  apb_write(RegFormat, 32'h0000_04A1);
  wait_cycles(CfgCheckClocks);
  expect_register(RegStatus, (SCH_HAS_10BIT != 0) << StatusCfgOk, 32'h1 << StatusCfgOk);
  apb_write(RegFormat, reg_reset(RegFormat, 1'b1, 1'b1));
  wait_cycles(CfgCheckClocks);

  // Reset returns every register to its reset value.
  apb_write(RegIrqEnable, IrqAll);
  apb_write(RegWinRow, 32'h0123_0045);
  restart();
  check_reset_values();
endtask

// CFG_OK against the legality rules of the interface datasheet, section 3.6
task automatic cfg_ok_case(input tb_cfg_t cfg, input bit legal, input string what);
  logic [31:0] status;
  configure(cfg);
  apb_read(RegStatus, status);
  expect_true($sformatf("CFG_OK %0d for %s, expected %0d", status[StatusCfgOk], what, legal),
              status[StatusCfgOk] == legal);
  expect_true($sformatf("model legality of %s", what), tb_cfg_legal() == int'(legal));
endtask

task automatic test_cfg_check();
  logic    [31:0] status;
  tb_cfg_t        cfg;
  int             widths    [$];
  int             rates     [$];
  int             height;
  bit             has_10bit;
  has_10bit = SCH_HAS_10BIT != 0;
  widths = '{64, 72, 80, 88, 96, 136, 144, 160, 168, 480, 1920};
  rates = '{6, 8, 10};
  foreach (rates[r])
    foreach (widths[w]) begin
      height = min_slice_h(widths[w], rates[r]);
      cfg = cfg_make(1920, 24, widths[w], height, rates[r] == 10, rates[r], '0);
      cfg_ok_case(cfg, rates[r] != 10 || has_10bit, $sformatf(
                  "%0d wide slices %0d high at %0d bpp", widths[w], height, rates[r]));
      if (height > 2) begin
        cfg.slice_h = height - 2;
        cfg_ok_case(cfg, 1'b0, $sformatf(
                    "%0d wide slices %0d high at %0d bpp", widths[w], height - 2, rates[r]));
      end
    end

  cfg = cfg_make(256, 64, 128, 16, 0, 8, '0);
  cfg_ok_case(cfg, 1'b1, "a plain frame");
  for (int gap = 0; gap < CfgCheckClocks + 4; gap += 2) begin
    apb_write(RegSliceSize, slice_size_word(cfg));
    wait_cycles(gap);
    apb_read(RegStatus, status);
    // The read samples STATUS gap + 3 clocks after the write took effect.
    if (gap + 3 <= CfgCheckClocks - 3)
      expect_true($sformatf("CFG_OK reads 0 %0d clocks after a write", gap + 3),
                  !status[StatusCfgOk]);
    else if (gap + 3 >= CfgCheckClocks + 3)
      expect_true($sformatf("CFG_OK reads 1 %0d clocks after a write", gap + 3),
                  status[StatusCfgOk]);
  end
  cfg.frame_w = 260;
  cfg_ok_case(cfg, 1'b0, "FRAME_W not a multiple of 8");
  cfg.frame_w = 56;
  cfg_ok_case(cfg, 1'b0, "FRAME_W below 64");
  cfg.frame_w = 1928;
  cfg_ok_case(cfg, 1'b0, "FRAME_W above 1920");
  cfg.frame_w = 1920;
  cfg.slice_w = 64;
  cfg.slice_h = 8;
  cfg_ok_case(cfg, 1'b1, "30 slices per row");
  cfg.slice_w = 56;
  cfg_ok_case(cfg, 1'b0, "SLICE_W below 64");
  cfg.slice_w = 1928;
  cfg_ok_case(cfg, 1'b0, "SLICE_W above 1920");
  cfg.slice_w = 100;
  cfg_ok_case(cfg, 1'b0, "SLICE_W not a multiple of 8");
  cfg = cfg_make(256, 64, 128, 16, 0, 8, '0);
  cfg.frame_h = 63;
  cfg_ok_case(cfg, 1'b0, "odd FRAME_H");
  cfg.frame_h = 56;
  cfg_ok_case(cfg, 1'b0, "FRAME_H not a multiple of SLICE_H");
  cfg.frame_h = 2176;
  cfg_ok_case(cfg, 1'b0, "FRAME_H above 2160");
  cfg.frame_h = 2160;
  cfg_ok_case(cfg, 1'b1, "FRAME_H of 2160");
  cfg = cfg_make(256, 64, 128, 16, 0, 8, '0);
  cfg.slice_h = 15;
  cfg.frame_h = 60;
  cfg_ok_case(cfg, 1'b0, "odd SLICE_H");
  cfg = cfg_make(256, 64, 128, 16, 0, 10, '0);
  cfg_ok_case(cfg, 1'b0, "8-bit at 10 bpp");
  cfg = cfg_make(256, 64, 128, 16, 1, 8, '0);
  cfg_ok_case(cfg, 1'b0, "10-bit at 8 bpp");
  cfg = cfg_make(256, 64, 128, 16, 0, 7, '0);
  cfg_ok_case(cfg, 1'b0, "7 bpp");
  cfg = cfg_make(256, 64, 128, 16, 0, 8, '0);
  cfg.qp_init = 15;
  cfg_ok_case(cfg, 1'b1, "QP_INIT at QP_MAX");
  cfg.qp_init = 16;
  cfg_ok_case(cfg, 1'b0, "QP_INIT above QP_MAX");
  cfg.depth10 = 1'b1;
  cfg.bpp = 10;
  cfg.qp_init = 19;
  cfg_ok_case(cfg, has_10bit, "10-bit QP_INIT at QP_MAX");
  cfg.qp_init = 20;
  cfg_ok_case(cfg, 1'b0, "10-bit QP_INIT above QP_MAX");
  cfg = cfg_make(256, 64, 64, 16, 0, 8, '0);
  cfg.partial = 1'b1;
  cfg.col0 = 1;
  cfg.col1 = 3;
  cfg.row0 = 2;
  cfg.row1 = 3;
  cfg_ok_case(cfg, 1'b1, "a window inside the frame");
  cfg.col1 = 4;
  cfg_ok_case(cfg, 1'b0, "a window past the last column");
  cfg.col1 = 3;
  cfg.row1 = 4;
  cfg_ok_case(cfg, 1'b0, "a window past the last row");
  cfg.row1 = 1;
  cfg_ok_case(cfg, 1'b0, "a window with rows reversed");
  cfg.row1 = 3;
  cfg.col0 = 3;
  cfg.col1 = 2;
  cfg_ok_case(cfg, 1'b0, "a window with columns reversed");
  cfg.partial = 1'b0;
  cfg_ok_case(cfg, 1'b1, "a reversed window without PARTIAL");
endtask

// =============================================================================
// Rates, geometry and content
// =============================================================================

// Every decoded block is also held to the error bound against its source.
task automatic encode_decode_list(input tb_cfg_t cfg, input string images[$]);
  int judged;
  foreach (images[index]) begin
    cfg.qp_init = int'($urandom_range(qp_max(cfg)));
    judged = tb_dec_bound_blocks();
    encode_decode(cfg, images[index]);
    expect_true($sformatf(
                "%0d decoder blocks of %s held to the error bound, expected %0d",
                tb_dec_bound_blocks() - judged,
                images[index],
                cfg.frame_w * cfg.frame_h / 16
                ), tb_dec_bound_blocks() - judged == cfg.frame_w * cfg.frame_h / 16);
  end
endtask

task automatic test_rate(input int bpp);
  case (bpp)
    6:
    encode_decode_list(cfg_make(256, 64, 128, 8, 0, 6, 32'h0000_0000),
                       '{"ppm:smptehdbars", "ppm:glyphs", "ppm:lines", "mixed"});
    8:
    encode_decode_list(cfg_make(256, 64, 128, 16, 0, 8, 32'h0010_0000),
                       '{"ppm:testsrc", "ppm:drawtext", "ppm:zoneplate", "ppm:mandelbrot"});
    default:
    encode_decode_list(cfg_make(256, 64, 96, 4, 1, 10, 32'h0020_0A30),
                       '{"ppm:gradients10", "ppm:ramps10", "ppm:glyphs10", "ppm:colorspectrum10"});
  endcase
endtask

task automatic run_geometries(input tb_cfg_t list[$], input string image);
  foreach (list[index]) begin
    if (list[index].depth10 && SCH_HAS_10BIT == 0) begin
      tb_note($sformatf(
              "frame %0dx%0d at 10 bpp left out, as the build has no 10-bit samples",
              list[index].frame_w,
              list[index].frame_h
              ));
      continue;
    end
    tb_note($sformatf(
            "frame %0dx%0d, slices %0dx%0d, %0d bpp, base 0x%08h",
            list[index].frame_w,
            list[index].frame_h,
            list[index].slice_w,
            list[index].slice_h,
            list[index].bpp,
            list[index].fm_base
            ));
    encode_decode(list[index], image);
  end
endtask

// One to thirty slices per row
task automatic test_slices();
  tb_cfg_t list[$];
  list.push_back(cfg_make(256, 8, 256, 2, 0, 8, 32'h0000_0000));
  list.push_back(cfg_make(512, 4, 256, 2, 0, 8, 32'h0001_0000));
  list.push_back(cfg_make(1920, 4, 640, 2, 0, 8, 32'h0002_0000));
  list.push_back(cfg_make(512, 8, 128, 4, 0, 6, 32'h0003_0000));
  list.push_back(cfg_make(1200, 8, 80, 4, 1, 10, 32'h0004_0000));
  list.push_back(cfg_make(1856, 6, 64, 6, 0, 8, 32'h0005_0000));
  list.push_back(cfg_make(1920, 6, 64, 6, 0, 8, 32'hFFFF_F000));
  list.push_back(cfg_make(1920, 8, 64, 4, 1, 10, 32'h0006_0000));
  run_geometries(list, "mixed");
endtask

// A last slice narrower than the others, down to 8 pixels
task automatic test_last_slice();
  tb_cfg_t list[$];
  list.push_back(cfg_make(200, 12, 64, 6, 0, 8, 32'h0000_0000));
  list.push_back(cfg_make(136, 8, 128, 4, 0, 6, 32'h0001_0000));
  list.push_back(cfg_make(520, 4, 256, 2, 1, 10, 32'h0002_0000));
  list.push_back(cfg_make(1864, 6, 64, 6, 0, 8, 32'h0003_0000));
  list.push_back(cfg_make(248, 6, 64, 6, 0, 6, 32'h0004_0000));
  list.push_back(cfg_make(960, 8, 136, 4, 0, 8, 32'h0005_0000));
  run_geometries(list, "mixed");
endtask

// A frame narrower than its slices is an illegal configuration, refused at
// SOF and at COMMIT, and a legal frame of one slice per row follows.
task automatic wide_slice_refused(input tb_cfg_t cfg);
  logic [31:0] status;
  int          writes;
  int          accepted;
  tb_note($sformatf(
          "frame %0dx%0d, slices %0dx%0d, %0d bpp",
          cfg.frame_w,
          cfg.frame_h,
          cfg.slice_w,
          cfg.slice_h,
          cfg.bpp
          ));
  configure(cfg);
  expect_register(RegStatus, 32'h0, 32'h1 << StatusCfgOk);
  expect_true($sformatf("model refuses SLICE_W %0d above FRAME_W %0d", cfg.slice_w, cfg.frame_w),
              tb_cfg_legal() == 0);
  clear_irq();
  tb_axi_forget_writes();
  writes   = tb_axi_stat(StatAw);
  accepted = tb_src_accepted();
  void'(tb_src_frame("mixed", 17, FaultNone, 0, 0, 1));
  enable_encoder();
  wait_irq(32'h1 << IrqCfgRefused, "CFG_REFUSED of a frame narrower than its slice", 100_000,
           status);
  waiting_for = "the refused frame to be dropped";
  while (tb_src_pending() != 0) @(posedge clk);
  wait_cycles(200);
  expect_true("the refused frame wrote nothing", tb_axi_stat(StatAw) == writes);
  expect_true("the refused frame was taken and dropped",
              tb_src_accepted() - accepted == cfg.frame_w * cfg.frame_h / 4);
  read_irq(status);
  void'(expect_equal("IRQ_STATUS after a refused frame", status, 32'h1 << IrqCfgRefused));
  expect_register(RegEncFrames, enc_count);

  // The same frame with slices as wide as the frame is legal.
  cfg.slice_w = cfg.frame_w;
  cfg.slice_h = min_slice_h(cfg.slice_w, cfg.bpp);
  encode_decode(cfg, "mixed");

  // A COMMIT of the wide slices is refused and leaves the committed set.
  clear_irq();
  apb_write(RegSliceSize, {4'h0, 12'(cfg.slice_h), 4'h0, 12'(cfg.frame_w + 8)});
  wait_cycles(CfgCheckClocks);
  expect_register(RegStatus, 32'h0, 32'h1 << StatusCfgOk);
  commit();
  wait_cycles(CfgCheckClocks);
  expect_register(RegIrqStatus, 32'h1 << IrqCfgRefused);
  decode(1);
endtask

task automatic test_wide_slice();
  wide_slice_refused(cfg_make(64, 48, 232, 6, 0, 6, 32'h0000_0000));
  wide_slice_refused(cfg_make(64, 72, 1920, 2, 0, 8, 32'h0002_0000));
  wide_slice_refused(cfg_make(200, 12, 208, 6, 0, 8, 32'h0001_0000));
  if (SCH_HAS_10BIT != 0) wide_slice_refused(cfg_make(104, 48, 328, 2, 1, 10, 32'h0003_0000));
endtask

// The smallest legal slices, then a refused geometry and a refused commit
task automatic test_min_slice();
  tb_cfg_t        list     [$];
  tb_cfg_t        cfg;
  logic    [31:0] status;
  int             writes;
  int             accepted;
  int             id;
  list.push_back(cfg_make(128, 12, 64, 6, 0, 6, 32'h0000_0000));
  list.push_back(cfg_make(176, 8, 88, 4, 0, 6, 32'h0001_0000));
  list.push_back(cfg_make(336, 4, 168, 2, 0, 6, 32'h0002_0000));
  list.push_back(cfg_make(128, 12, 64, 6, 0, 8, 32'h0003_0000));
  list.push_back(cfg_make(144, 8, 72, 4, 0, 8, 32'h0004_0000));
  list.push_back(cfg_make(288, 4, 144, 2, 0, 8, 32'h0005_0000));
  list.push_back(cfg_make(128, 8, 64, 4, 1, 10, 32'h0006_0000));
  list.push_back(cfg_make(192, 4, 96, 2, 1, 10, 32'h0007_0000));
  run_geometries(list, "mixed");

  // Four lines of 64-pixel slices are below the 8 bpp minimum of six.
  cfg = cfg_make(128, 8, 64, 4, 0, 8, 32'h0008_0000);
  configure(cfg);
  expect_register(RegStatus, 32'h0, 32'h1 << StatusCfgOk);
  clear_irq();
  tb_axi_forget_writes();
  writes   = tb_axi_stat(StatAw);
  accepted = tb_src_accepted();
  void'(tb_src_frame("mixed", 7, FaultNone, 0, 0, 1));
  enable_encoder();
  wait_irq(32'h1 << IrqCfgRefused, "CFG_REFUSED of an illegal frame", 100_000, status);
  waiting_for = "the refused frame to be dropped";
  while (tb_src_pending() != 0) @(posedge clk);
  wait_cycles(200);
  expect_true("the refused frame wrote nothing", tb_axi_stat(StatAw) == writes);
  expect_true("the refused frame was taken and dropped",
              tb_src_accepted() - accepted == 128 * 8 / 4);
  read_irq(status);
  void'(expect_equal("IRQ_STATUS after a refused frame", status, 32'h1 << IrqCfgRefused));
  expect_register(RegEncFrames, enc_count);

  // The next legal frame is encoded as usual.
  cfg.slice_h = 8;
  configure(cfg);
  encode_image("mixed");

  // An illegal COMMIT leaves the committed set, so the decoder keeps it.
  clear_irq();
  apb_write(RegSliceSize, {4'h0, 12'd2, 4'h0, 12'd64});
  commit();
  wait_cycles(CfgCheckClocks);
  expect_register(RegIrqStatus, 32'h1 << IrqCfgRefused);
  decode(1);
endtask

task automatic test_content(input string images[$], input bit midpoint_rule);
  tb_cfg_t rates[$];
  rates.push_back(cfg_make(256, 64, 128, 8, 0, 6, 32'h0000_0000));
  rates.push_back(cfg_make(256, 64, 128, 16, 0, 8, 32'h0001_0000));
  if (SCH_HAS_10BIT != 0) rates.push_back(cfg_make(256, 64, 96, 4, 1, 10, 32'h0002_0000));
  tb_require_midpoint(int'(midpoint_rule));
  foreach (rates[r])
    foreach (images[index]) begin
      if (images[index] == "ppm:bars10" && !rates[r].depth10) continue;
      encode_decode(rates[r], images[index]);
    end
  tb_require_midpoint(0);
endtask

// Noise that spends the budget, then a sharp edge in the last block of every
// slice. Only transform, DPCM and block prediction can cost more than a
// block's share, so the budget runs short only when the mode mask holds one.
task automatic test_last_edge();
  tb_cfg_t list     [$];
  int      id;
  int      headroom;
  int      nearly;
  list.push_back(cfg_make(256, 64, 128, 8, 0, 6, 32'h0000_0000));
  list.push_back(cfg_make(256, 64, 128, 16, 0, 8, 32'h0001_0000));
  list.push_back(cfg_make(200, 24, 64, 6, 0, 8, 32'h0002_0000));
  if (SCH_HAS_10BIT != 0) list.push_back(cfg_make(256, 64, 96, 4, 1, 10, 32'h0003_0000));
  foreach (list[index]) begin
    list[index].qp_init = 0;
    configure(list[index]);
    encode($sformatf("lastedge:%0d:%0d", list[index].slice_w, list[index].slice_h), FaultNone, 0, 0,
           id);
    decode(1);
    headroom = tb_enc_last_headroom(id);
    nearly   = tb_cfg_forced_reserve() + 16 * list[index].bpp;
    tb_note($sformatf(
            "%0d bpp: at least %0d bits left for the last block of a slice, %0d or less is nearly spent",
            list[index].bpp,
            headroom,
            nearly
            ));
    if ((MODES & (MaskTransform | MaskDpcm | MaskBp)) != 0)
      expect_true(
          $sformatf(
          "the budget is nearly spent at the last block of a slice (%0d bits left)", headroom),
          headroom <= nearly);
    else tb_note("budget check not applied: the mode mask holds midpoint and flat/two-color only");
  end
endtask

// =============================================================================
// Framing errors
// =============================================================================

task automatic framing_case(input tb_cfg_t cfg, input string what, input int fault, input int arg0,
                            input int arg1, input int event_bit, input logic [31:0] optional = '0);
  logic [31:0] status;
  logic [31:0] want;
  int          id;
  tb_note(what);
  clear_irq();
  apb_write(RegIrqEnable, 32'h1 << event_bit);
  encode("mixed", fault, arg0, arg1, id);
  waiting_for = "the trailing beats";
  while (tb_src_pending() != 0) @(posedge clk);
  wait_cycles(20);
  read_irq(status);
  want = (32'h1 << IrqEncDone) | (32'h1 << event_bit);
  void'(expect_equal($sformatf("IRQ_STATUS after %s", what), status & ~optional, want));
  expect_true($sformatf("irq is high with the event of %s enabled", what), irq === 1'b1);
  clear_irq(32'h1 << event_bit);
  wait_cycles(1);
  expect_true($sformatf("irq is low once the event of %s is cleared", what), irq === 1'b0);
  apb_write(RegIrqEnable, '0);
endtask

task automatic test_framing();
  tb_cfg_t        cfg;
  tb_cfg_t        next;
  logic    [31:0] status;
  int             cut;
  int             id;
  cfg = cfg_make(256, 32, 128, 8, 0, 8, 32'h0000_0000);
  configure(cfg);
  encode_image("mixed");

  framing_case(cfg, "beats ahead of SOF", FaultBeforeSof, 7, 0, IrqInDrop);
  framing_case(cfg, "beats after the last line", FaultAfterFrame, 9, 0, IrqInDrop);
  framing_case(cfg, "a short line", FaultShortLine, 5, 12, IrqLineShort);
  framing_case(cfg, "a short first line", FaultShortLine, 0, 3, IrqLineShort);
  framing_case(cfg, "SOF and EOL on one beat", FaultSofEol, 0, 0, IrqLineShort);
  framing_case(cfg, "a long line", FaultLongLine, 9, 3, IrqLineLong);
  // Beats past the last line's end are also beats after the frame's last
  // line, so IN_DROP may come with LINE_LONG there.
  framing_case(cfg, "a long last line", FaultLongLine, 31, 1, IrqLineLong, 32'h1 << IrqInDrop);
  framing_case(cfg, "a decoded short line", FaultShortLine, 17, 30, IrqLineShort);
  decode(1);

  // Early SOF at a line boundary and inside a line. The cut frame and the
  // next one go to different bases, moved once the cut frame has started.
  for (int round = 0; round < 2; round++) begin
    tb_note(round == 0 ? "an early SOF at a line start" : "an early SOF inside a line");
    cfg.fm_base = 32'h0010_0000;
    configure(cfg);
    clear_irq();
    cut = tb_src_frame("mixed", int'($urandom()), FaultEarlySof, round == 0 ? 12 : 20,
                       round == 0 ? 0 : 11, 0);
    next = cfg;
    next.fm_base = 32'h0020_0000;
    tell_models(next);
    id = tb_src_frame("ramps", int'($urandom()), FaultNone, 0, 0, 0);
    waiting_for = "the cut frame to start";
    while (tb_src_frame_cycle(cut, 0) < 0) @(posedge clk);
    apb_write(RegFmBase, next.fm_base);
    waiting_for = "both frames";
    while (tb_src_pending() != 0) @(posedge clk);
    wait_irq(32'h1 << IrqEncDone, "ENC_DONE after an early SOF", enc_limit, status);
    waiting_for = "ENC_FRAMES to count both frames";
    forever begin
      apb_read(RegEncFrames, status);
      if (status >= 32'(enc_count + 2)) break;
      wait_cycles(PollCycles);
    end
    void'(tb_check_memory(cut));
    void'(tb_check_memory(id));
    expect_true("both frames were reconstructed", tb_enc_pending() == 0);
    enc_count += 2;
    expect_register(RegEncFrames, enc_count);
    read_irq(status);
    void'(expect_equal(
        "IRQ_STATUS after an early SOF", status, (32'h1 << IrqEncDone) | (32'h1 << IrqSofEarly)
    ));
  end
  decode(1);
endtask

// Random faults at random places, each in a random small configuration
task automatic test_framing_random();
  tb_cfg_t        cfg;
  logic    [31:0] status;
  logic    [31:0] want;
  logic    [31:0] optional;
  int             fault;
  int             line;
  int             beat;
  int             beats;
  int             event_bit;
  int             id;
  for (int round = 0; round < 12; round++) begin
    cfg = cfg_make(8 * int'($urandom_range(8, 40)), 0, 64, 0, 0, 8, 32'h0030_0000);
    cfg.slice_w = 8 * int'($urandom_range(8, cfg.frame_w / 8));
    cfg.slice_h = min_slice_h(cfg.slice_w, 8) + 2 * int'($urandom_range(1));
    cfg.frame_h = cfg.slice_h * int'($urandom_range(1, 3));
    configure(cfg);
    beats = cfg.frame_w / 4;
    fault = int'($urandom_range(FaultBeforeSof, FaultEarlySof));
    line = int'($urandom_range(cfg.frame_h - 1));
    beat = int'($urandom_range(beats - 2));
    optional = '0;
    case (fault)
      FaultBeforeSof, FaultAfterFrame: begin
        event_bit = IrqInDrop;
        line = int'($urandom_range(1, 9));
      end
      FaultShortLine, FaultSofEol: event_bit = IrqLineShort;
      FaultLongLine: begin
        event_bit = IrqLineLong;
        beat = int'($urandom_range(1, 5));
        if (line == cfg.frame_h - 1) optional = 32'h1 << IrqInDrop;
      end
      default: begin
        event_bit = IrqSofEarly;
        if (line == 0 && beat == 0) beat = 1;
      end
    endcase
    tb_note($sformatf(
            "frame %0dx%0d, slices %0dx%0d, fault %0d at line %0d beat %0d",
            cfg.frame_w,
            cfg.frame_h,
            cfg.slice_w,
            cfg.slice_h,
            fault,
            line,
            beat
            ));
    clear_irq();
    want = (32'h1 << IrqEncDone) | (32'h1 << event_bit);
    if (fault == FaultEarlySof) begin
      void'(tb_src_frame("mixed", int'($urandom()), fault, line, beat, 0));
      id = tb_src_frame("ramps", int'($urandom()), FaultNone, 0, 0, 0);
      enable_encoder();
      waiting_for = "ENC_FRAMES to count the cut frame and the next";
      forever begin
        apb_read(RegEncFrames, status);
        if (status >= 32'(enc_count + 2)) break;
        wait_cycles(PollCycles);
      end
      void'(tb_check_memory(id));
      expect_true("both frames were reconstructed", tb_enc_pending() == 0);
      enc_count += 2;
    end else begin
      encode("mixed", fault, line, beat, id);
      waiting_for = "the trailing beats";
      while (tb_src_pending() != 0) @(posedge clk);
      wait_cycles(20);
    end
    read_irq(status);
    void'(expect_equal("IRQ_STATUS after the fault", status & ~optional, want));
  end
  decode(1);
endtask

// =============================================================================
// Enables
// =============================================================================

// Clearing ENC_EN inside a frame lets it complete and holds the next SOF.
task automatic test_enable();
  tb_cfg_t        cfg;
  logic    [31:0] status;
  int             id;
  int             accepted;
  cfg = cfg_make(256, 64, 128, 16, 0, 8, 32'h000D_0000);
  configure(cfg);
  clear_irq();
  id = tb_src_frame("ppm:testsrc", 12, FaultNone, 0, 0, 0);
  enable_encoder();
  waiting_for = "the encoder to be inside the frame";
  while (tb_src_pending() > 3000) @(posedge clk);
  expect_register(RegStatus, 32'h1 << StatusEncBusy, 32'h1 << StatusEncBusy);
  set_ctrl(1'b0, 1'b0, 1'b0);
  wait_irq(32'h1 << IrqEncDone, "ENC_DONE of the frame running when ENC_EN cleared", enc_limit,
           status);
  check_encoded(id);
  expect_register(RegStatus, 32'h0, 32'h1 << StatusEncBusy);

  clear_irq();
  accepted = tb_src_accepted();
  id = tb_src_frame("ppm:glyphs", 13, FaultNone, 0, 0, 0);
  wait_cycles(2000);
  expect_true("no beat is taken while ENC_EN is clear", tb_src_accepted() == accepted);
  expect_register(RegIrqStatus, 32'h0);
  enable_encoder();
  wait_irq(32'h1 << IrqEncDone, "ENC_DONE once ENC_EN is set again", enc_limit, status);
  check_encoded(id);
  decode(1);
endtask

// =============================================================================
// Frame memory errors
// =============================================================================

task automatic test_axi_errors();
  tb_cfg_t        cfg;
  logic    [31:0] status;
  logic    [31:0] errors;
  int             flags;
  cfg = cfg_make(256, 64, 128, 16, 0, 8, 32'h0003_0000);
  configure(cfg);
  clear_irq();

  // Write responses
  tb_axi_write_errors(2, RespSlverr);
  tb_axi_write_errors(3, 0);
  tb_axi_write_errors(1, RespDecerr);
  encode_image("ppm:testsrc");
  expect_true("every queued write error was used", tb_axi_stat(StatErrorsQueued) == 0);
  read_irq(status);
  expect_true("AXI_WR_ERR is set", status[IrqAxiWrErr]);
  expect_true("AXI_RD_ERR is clear", !status[IrqAxiRdErr]);
  expect_register(RegAxiErrors, 32'd3);
  expect_register(RegAxiErrors, 32'd3);
  encode_image("ppm:glyphs");
  expect_register(RegAxiErrors, 32'd3);
  apb_write(RegAxiErrors, 32'h0);
  expect_register(RegAxiErrors, 32'h0);
  read_irq(status);
  expect_true("AXI_WR_ERR stays set after the counter is cleared", status[IrqAxiWrErr]);
  clear_irq();

  // Read beats: slice 0 and slice 3 each lose one beat to an error.
  tb_axi_poison(int'(cfg.fm_base) + 32, RespSlverr);
  tb_axi_poison(int'(cfg.fm_base) + 3 * tb_cfg_slice_bytes() + 1024, RespDecerr);
  flags = tb_dec_expect(1);
  decode_expected(2, flags);
  apb_read(RegAxiErrors, errors);
  void'(expect_equal("read errors counted", errors, {16'(tb_axi_stat(StatReadErrors)), 16'h0}));
  expect_true("two frames read each poisoned beat", tb_axi_stat(StatReadErrors) >= 4);
  read_irq(status);
  expect_true("AXI_RD_ERR is set", status[IrqAxiRdErr]);
  expect_true("AXI_WR_ERR is clear", !status[IrqAxiWrErr]);

  // Traffic continues with clean data.
  tb_axi_unpoison_all();
  apb_write(RegAxiErrors, 32'h0);
  clear_irq();
  decode(1);
  encode_decode(cfg, "ppm:drawtext");
  expect_register(RegAxiErrors, 32'h0);
endtask

// =============================================================================
// Gaps, backpressure and latency
// =============================================================================

task automatic test_gaps();
  tb_src_gaps(30);
  tb_panel_timing(12, 40, 30);
  tb_axi_timing(40, 60, 60, 30, 25);
  encode_decode(cfg_make(256, 64, 128, 16, 0, 8, 32'h0000_0000), "ppm:testsrc");
  encode_decode(cfg_make(256, 64, 64, 8, 0, 6, 32'h0001_0FF0), "ppm:drawtext");
  if (SCH_HAS_10BIT != 0)
    encode_decode(cfg_make(256, 64, 96, 4, 1, 10, 32'h0002_0000), "ppm:ramps10");
  tb_src_gaps(60);
  tb_panel_timing(0, 0, 70);
  tb_axi_timing(5, 200, 200, 50, 50);
  encode_decode(cfg_make(256, 32, 256, 8, 0, 8, 32'h0003_0000), "mixed");
  tb_src_gaps(0);
  tb_panel_timing(0, 0, 0);
  tb_axi_timing(1, 0, 0, 0, 0);
  encode_decode(cfg_make(256, 32, 128, 4, 0, 8, 32'h0004_0000), "ppm:zoneplate");
  tb_axi_timing(40, 0, 0, 0, 0);
endtask

// =============================================================================
// Reset in traffic
// =============================================================================

// Setup phase of an APB read of ID
task automatic apb_setup_id();
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= 1'b0;
  paddr   <= RegId;
  pstrb   <= 4'h0;
endtask

// Resets the block and the models for the given number of clocks, with an
// APB read of ID and a stream beat already offered in the first clock after
// reset. The beat is left over, so the next frame raises IN_DROP.
task automatic reset_with_access(input int clocks = 4);
  rst_n <= 1'b0;
  if (clocks == 1) apb_setup_id();

  // The models are reset at the falling edge. They have taken the last edge
  // before the reset by then, and the source loads the left-over beat at the
  // first edge in it, so the beat is offered after a one-clock reset too.
  @(negedge clk);
  tb_reset_models();
  ctrl_value = '0;
  enc_count  = 0;
  dec_base   = tb_panel_frames();
  tb_src_junk(1, 5);
  if (clocks > 1) begin
    wait_cycles(clocks - 1);
    apb_setup_id();
  end
  @(posedge clk);
  rst_n   <= 1'b1;
  penable <= 1'b1;

  @(posedge clk);
  expect_true("pready is high in the first clock after reset", pready === 1'b1);
  void'(expect_equal("ID read in the first clock after reset", prdata, IdValue));
  expect_true("pslverr is low for ID", pslverr === 1'b0);
  expect_true("a beat is offered in the first clock after reset", s_axis_tvalid === 1'b1);
  expect_true("s_axis_tready is low while the encoder is disabled", s_axis_tready === 1'b0);
  psel    <= 1'b0;
  penable <= 1'b0;
endtask

task automatic test_reset();
  tb_cfg_t        cfg;
  logic    [31:0] data;
  logic    [31:0] status;
  int             id;
  cfg = cfg_make(256, 64, 128, 16, 0, 8, 32'h0005_0000);
  configure(cfg);
  encode_image("ppm:testsrc");

  // Reset while the encoder takes a frame and writes
  clear_irq();
  id = tb_src_frame("ppm:glyphs", 3, FaultNone, 0, 0, 0);
  enable_encoder();
  waiting_for = "half of the frame";
  while (tb_src_pending() > 2048) @(posedge clk);
  restart();
  check_reset_values();

  // Reset while the decoder runs, then an APB access and a stream beat in
  // the first clock after reset
  configure(cfg);
  commit();
  void'(tb_dec_expect(1));
  set_ctrl(1'b0, 1'b1, 1'b0);
  waiting_for = "the decoder to be inside a frame";
  while (!tb_panel_busy()) @(posedge clk);
  wait_cycles(300);
  reset_with_access();
  check_reset_values();

  // The beat left over is dropped as input before SOF, and work resumes.
  configure(cfg);
  clear_irq();
  encode("ppm:lines", FaultNone, 0, 0, id);
  read_irq(status);
  void'(expect_equal(
      "IRQ_STATUS after the left-over beat and a frame",
      status,
      (32'h1 << IrqEncDone) | (32'h1 << IrqInDrop)
  ));
  decode(2);
endtask

// Resets with the decoder inside a frame, in turn with the encoder writing
// the next frame and alone, at the start, middle and end of the frame. After
// each, the first read must lie in slice row 0 and every burst must be whole,
// and the next frames through both directions must be right. With
// decode_left, memory as the reset left it is decoded first, which holds a
// slice cut in mid-write whenever the encoder was busy.
task automatic test_dec_reset(input bit decode_left);
  tb_cfg_t        cfg;
  logic    [31:0] status;
  int             id;
  int             beats;
  int             point;
  int             first;
  int             row_bytes;
  bit             encoding;
  cfg   = cfg_make(256, 64, 128, 8, 0, 8, 32'h0012_0000);
  beats = cfg.frame_w * cfg.frame_h / 4;
  configure(cfg);
  row_bytes = tb_cfg_slice_bytes() * cfg.frame_w / cfg.slice_w;
  for (int round = 0; round < 6; round++) begin
    encoding = round % 2 == 0;
    case (round / 2)
      0: point = int'($urandom_range(1, beats / 8));
      1: point = int'($urandom_range(beats / 3, 2 * beats / 3));
      default: point = int'($urandom_range(7 * beats / 8, beats - 2));
    endcase
    configure(cfg);
    encode_image("ppm:testsrc");
    void'(tb_dec_expect(1));
    if (encoding) begin
      tb_src_gaps(50);
      id = tb_src_frame("ppm:glyphs", int'($urandom()), FaultNone, 0, 0, 0);
      void'(tb_dec_expect_frame(id, 0));
    end
    set_ctrl(encoding, 1'b1, 1'b0);
    waiting_for = "the decoder's frame";
    while (!tb_panel_busy()) @(posedge clk);
    wait_cycles(point);
    apb_read(RegStatus, status);
    tb_note($sformatf(
            "reset %0d clocks into a decoded frame, %s, STATUS 0x%08h",
            point + 3,
            encoding ? "the encoder busy" : "the decoder alone",
            status
            ));
    expect_true("the decoder is inside a frame at the reset", tb_panel_busy() == 1);
    void'(expect_equal(
        "ENC_BUSY and DEC_BUSY at the reset", status & 32'h3, {30'h0, 1'b1, encoding}
    ));
    tb_src_gaps(0);
    reset_with_access();
    check_reset_values();

    // The first frame after reset, from memory as the reset left it or from
    // a new frame
    configure(cfg);
    if (decode_left || !encoding) begin
      commit();
      decode(1);
    end else begin
      encode_decode(cfg, "ppm:lines");
    end
    expect_true("a read burst was taken after reset", tb_axi_first(StatAr, first) == 1);
    expect_true($sformatf("the first read after reset, at 0x%08h, lies in slice row 0", first),
                32'(first) - cfg.fm_base < 32'(row_bytes));
    expect_true("every read burst is whole", tb_axi_stat(StatReadsOpen) == 0);

    encode_decode(cfg, "ppm:drawtext");
    expect_true("a write burst was taken after reset", tb_axi_first(StatAw, first) == 1);
    expect_true("every write burst is answered", tb_axi_stat(StatWritesOpen) == 0);
  end
endtask

// Resets at random times while both directions run, each followed by a
// check of the register map and a frame through both directions.
task automatic test_reset_random();
  tb_cfg_t cfg;
  int      id;
  for (int round = 0; round < 5; round++) begin
    cfg = cfg_make(8 * int'($urandom_range(16, 40)), 16, 64, 8, 0, 8, 32'h0040_0000);
    cfg.slice_w = 8 * int'($urandom_range(8, cfg.frame_w / 8));
    configure(cfg);
    encode_image("mixed");
    void'(tb_dec_expect(1));
    id = tb_src_frame("ppm:glyphs", int'($urandom()), FaultNone, 0, 0, 0);
    void'(tb_dec_expect_frame(id, 0));
    set_ctrl(1'b1, 1'b1, 1'b0);
    wait_cycles(int'($urandom_range(20, 3000)));
    tb_note($sformatf("reset %0d at cycle %0d", round, cycle));
    restart();
    check_reset_values();
    encode_decode(cfg, "ppm:testsrc");
  end
endtask

// =============================================================================
// Short resets in traffic
// =============================================================================

localparam int PulseRounds = 24;
localparam int TransferWait = 4000;

typedef enum int {
  TransferWrite,
  TransferRead,
  TransferPixel
} transfer_e;

// Waits for a clock in which a transfer of the given kind is taken, judged at
// the falling edge, and returns at the next rising edge. A reset started
// there falls in the clock after the transfer. A pixel counts only inside a
// decoded frame, so never the SOF beat. The open bursts are counted at the
// same falling edge.
task automatic wait_transfer(input transfer_e kind, output bit found, output int writes_open,
                             output int reads_open);
  found = 1'b0;
  for (int count = 0; count < TransferWait && !found; count++) begin
    @(negedge clk);
    case (kind)
      TransferWrite: found = m_axi_wvalid && m_axi_wready;
      TransferRead:  found = m_axi_rvalid && m_axi_rready;
      default:       found = m_axis_tvalid && m_axis_tready && tb_panel_busy() != 0;
    endcase
  end
  writes_open = tb_axi_stat(StatWritesOpen);
  reads_open  = tb_axi_stat(StatReadsOpen);
  @(posedge clk);
endtask

// Resets of one clock, and every sixth of two to six, while the encoder
// writes, the decoder reads and the panel takes pixels. Each is followed by
// the checks of the first clock, the reset values and a frame through both
// directions.
task automatic test_reset_pulse();
  tb_cfg_t   cfg;
  string     images      [$];
  transfer_e kind;
  bit        found;
  int        id;
  int        clocks;
  int        writes_open;
  int        reads_open;
  int        with_writes;
  int        with_reads;
  int        with_pixels;
  int        longer;
  images = '{"ppm:glyphs", "ppm:drawtext", "mixed", "ppm:zoneplate"};
  cfg = cfg_make(256, 16, 128, 8, 0, 8, 32'h0060_0000);
  with_writes = 0;
  with_reads = 0;
  with_pixels = 0;
  longer = 0;
  configure(cfg);
  encode_image("ppm:testsrc");

  for (int round = 0; round < PulseRounds; round++) begin
    kind   = transfer_e'(round % 3);
    clocks = round % 6 == 5 ? int'($urandom_range(2, 6)) : 1;

    // Both directions run
    void'(tb_dec_expect(1));
    id = tb_src_frame(images[round%images.size()], int'($urandom()), FaultNone, 0, 0, 0);
    void'(tb_dec_expect_frame(id, 0));
    set_ctrl(1'b1, 1'b1, 1'b0);
    wait_cycles(int'($urandom_range(20, 800)));
    waiting_for = "a transfer to reset in";
    wait_transfer(kind, found, writes_open, reads_open);
    tb_note($sformatf(
            "reset %0d of %0d clocks after a %s transfer at cycle %0d, %0d writes and %0d reads open",
            round,
            clocks,
            kind.name(),
            cycle,
            writes_open,
            reads_open
            ));
    expect_true($sformatf("reset %0d found a %s transfer", round, kind.name()), found);
    if (kind == TransferWrite && found && writes_open > 0) with_writes++;
    if (kind == TransferRead && found && reads_open > 0) with_reads++;
    if (kind == TransferPixel && found) with_pixels++;
    if (clocks > 1) longer++;
    reset_with_access(clocks);
    check_reset_values();

    // Recovery
    configure(cfg);
    encode_image(images[(round+1)%images.size()]);
    decode(1);
  end

  expect_true($sformatf("%0d resets hit open write bursts", with_writes),
              with_writes == PulseRounds / 3);
  expect_true($sformatf("%0d resets hit open read bursts", with_reads),
              with_reads == PulseRounds / 3);
  expect_true($sformatf("%0d resets hit a decoded frame", with_pixels),
              with_pixels == PulseRounds / 3);
  expect_true($sformatf("%0d resets were longer than one clock", longer), longer > 0);
endtask

// One-clock resets swept over the clocks after the last input beat of two
// flat frames, in a single 104x8 slice at 8 bpp. The slice region is mostly
// zero fill, which the mux writes in this window. Each reset is followed by
// the checks of the first clock and a frame through both directions.
localparam int FillFirst = 60;
localparam int FillLast = 130;
localparam int FillStep = 2;

task automatic test_reset_zero_fill();
  tb_cfg_t cfg;
  int      frames      [2];
  int      last_beat;
  int      writes_open;
  int      with_writes;
  cfg = cfg_make(104, 8, 104, 8, 0, 8, 32'h0070_0000);
  with_writes = 0;

  for (int offset = FillFirst; offset <= FillLast; offset += FillStep) begin
    configure(cfg);
    encode_image("ppm:testsrc");
    void'(tb_dec_expect(1));
    set_ctrl(1'b1, 1'b1, 1'b0);
    foreach (frames[index]) begin
      frames[index] = tb_src_frame("flat", int'($urandom()), FaultNone, 0, 0, 0);
      void'(tb_dec_expect_frame(frames[index], 0));
    end

    // rst_n is sampled low at the edge offset clocks after the last beat.
    waiting_for = "the last beat of the second flat frame";
    do @(negedge clk); while (tb_src_frame_cycle(frames[1], 1) < 0);
    last_beat = tb_src_frame_cycle(frames[1], 1);
    while (tb_cycle() < last_beat + offset - 2) @(negedge clk);
    writes_open = tb_axi_stat(StatWritesOpen);
    if (m_axi_awvalid || m_axi_wvalid || writes_open > 0) with_writes++;
    tb_note($sformatf(
            "reset %0d clocks after the last beat, %0d writes open, awvalid %b, wvalid %b",
            offset,
            writes_open,
            m_axi_awvalid,
            m_axi_wvalid
            ));
    @(posedge clk);
    reset_with_access(1);

    configure(cfg);
    encode_image("ppm:drawtext");
    decode(1);
  end

  expect_true($sformatf("%0d resets hit the writes after the last beat", with_writes),
              with_writes >= 3);
endtask

// Windows of random shape in random small configurations
task automatic test_partial_random();
  tb_cfg_t full;
  tb_cfg_t window;
  int      columns;
  int      rows;
  for (int round = 0; round < 6; round++) begin
    full = cfg_make(8 * int'($urandom_range(16, 80)), 0, 64, 0, 0, 8, 32'h0050_0000);
    full.slice_w = 8 * int'($urandom_range(8, full.frame_w < 192 ? full.frame_w / 8 : 24));
    full.slice_h = min_slice_h(full.slice_w, 8);
    columns = (full.frame_w + full.slice_w - 1) / full.slice_w;
    rows = int'($urandom_range(1, 4));
    full.frame_h = full.slice_h * rows;
    encode_decode(full, "ppm:testsrc");
    window = full;
    window.partial = 1'b1;
    window.col0 = int'($urandom_range(columns - 1));
    window.col1 = int'($urandom_range(window.col0, columns - 1));
    window.row0 = int'($urandom_range(rows - 1));
    window.row1 = int'($urandom_range(window.row0, rows - 1));
    tb_note($sformatf(
            "frame %0dx%0d, slices %0dx%0d, window columns %0d..%0d rows %0d..%0d",
            full.frame_w,
            full.frame_h,
            full.slice_w,
            full.slice_h,
            window.col0,
            window.col1,
            window.row0,
            window.row1
            ));
    tb_axi_forget_writes();
    configure(window);
    encode_image("ppm:zoneplate");
    tell_models(full);
    decode(1);
    window.partial = 1'b0;
    configure(window);
  end
endtask

// =============================================================================
// Partial update and format change against a running decoder
// =============================================================================

task automatic test_partial();
  tb_cfg_t        full;
  tb_cfg_t        window;
  tb_cfg_t        other;
  logic    [31:0] status;
  int             writes;
  int             start;
  int             id;
  full = cfg_make(256, 64, 64, 16, 0, 8, 32'h0007_0000);
  encode_decode(full, "ppm:testsrc");

  // A window of two by two slices
  window = full;
  window.partial = 1'b1;
  window.col0 = 1;
  window.col1 = 2;
  window.row0 = 1;
  window.row1 = 2;
  tb_axi_forget_writes();
  configure(window);
  encode_image("ppm:drawtext");
  window.partial = 1'b0;
  tell_models(window);
  decode(1);

  // A window in another format is refused and writes nothing.
  other = window;
  other.partial = 1'b1;
  other.bpp = 6;
  configure(other);
  clear_irq();
  tb_axi_forget_writes();
  writes = tb_axi_stat(StatAw);
  void'(tb_src_frame("ppm:glyphs", 4, FaultNone, 0, 0, 1));
  wait_irq(32'h1 << IrqPartialRefused, "PARTIAL_REFUSED", 100_000, status);
  waiting_for = "the refused window to be dropped";
  while (tb_src_pending() != 0) @(posedge clk);
  wait_cycles(200);
  expect_true("the refused window wrote nothing", tb_axi_stat(StatAw) == writes);
  read_irq(status);
  void'(expect_equal("IRQ_STATUS after a refused window", status, 32'h1 << IrqPartialRefused));

  // One slice, written while the decoder runs frame after frame. Every
  // frame must show the slice row wholly old or wholly new.
  window = full;
  window.partial = 1'b1;
  window.col0 = 2;
  window.col1 = 2;
  window.row0 = 1;
  window.row1 = 1;
  configure(window);
  void'(tb_dec_expect(1));
  clear_irq();
  start = tb_panel_frames();
  set_ctrl(1'b1, 1'b1, 1'b1);
  wait_panel_frames(start + 1, "the first decoded frame");
  waiting_for = "the decoder to be inside its second frame";
  while (!tb_panel_busy()) @(posedge clk);
  wait_cycles(700);
  id = tb_src_frame("ppm:zoneplate", 9, FaultNone, 0, 0, 0);
  void'(tb_dec_expect_frame(id, 0));
  wait_irq(32'h1 << IrqEncDone, "ENC_DONE of the one-slice window", enc_limit, status);
  check_encoded(id);
  start = tb_panel_frames();
  wait_panel_frames(start + 2, "two frames after the window");
  set_ctrl(1'b1, 1'b0, 1'b1);
  wait_status_clear(StatusDecBusy, "DEC_BUSY to clear");
  expect_true("the last decoded frame shows the new slice", tb_dec_last_newest() == 1);
  expect_register(RegDecFrames, tb_panel_frames() - dec_base);
endtask

task automatic test_format_change();
  tb_cfg_t        old_format;
  tb_cfg_t        new_format;
  logic    [31:0] status;
  bit             held;
  bit             done;
  int             start;
  int             id;
  old_format = cfg_make(256, 64, 128, 16, 0, 8, 32'h0008_0000);
  new_format =
      cfg_make(320, 48, 160, 8, SCH_HAS_10BIT != 0, SCH_HAS_10BIT != 0 ? 10 : 6, 32'h0008_0000);
  configure(old_format);
  encode_image("ppm:testsrc");

  void'(tb_dec_expect(1));
  start = tb_panel_frames();
  set_ctrl(1'b1, 1'b1, 1'b0);
  wait_panel_frames(start + 1, "the first decoded frame");
  waiting_for = "the decoder to be inside its second frame";
  while (!tb_panel_busy()) @(posedge clk);
  wait_cycles(200);

  // The new format is programmed and its frame sent while the decoder runs.
  configure(new_format);
  clear_irq();
  id = tb_src_frame(SCH_HAS_10BIT != 0 ? "ppm:gradients10" : "ppm:glyphs", 11, FaultNone, 0, 0, 0);
  void'(tb_dec_expect_frame(id, 0));
  held = 1'b0;
  done = 1'b0;
  waiting_for = "ENC_DONE of the new format";
  while (!done) begin
    apb_read(RegStatus, status);
    held |= status[StatusFmtHold];
    apb_read(RegIrqStatus, status);
    done = status[IrqEncDone];
  end
  expect_true("FMT_HOLD was seen while the new format waited", held);
  check_encoded(id);
  start = tb_panel_frames();
  wait_panel_frames(start + 2, "two frames after the change");
  set_ctrl(1'b1, 1'b0, 1'b0);
  wait_status_clear(StatusDecBusy, "DEC_BUSY to clear");
  expect_true("the last decoded frame has the new format", tb_dec_last_newest() == 1);
  expect_register(RegStatus, 32'h0, 32'h1 << StatusFmtHold);
endtask

// Three full frames back to back while the decoder runs frame after frame.
// Every slice row of every decoded frame must come wholly from one of them
// or from the memory before.
task automatic test_concurrent();
  tb_cfg_t        cfg;
  logic    [31:0] status;
  string          images [$];
  int             id;
  int             start;
  cfg = cfg_make(256, 64, 128, 8, 0, 8, 32'h000E_0000);
  configure(cfg);
  encode_image("ppm:testsrc");
  tb_src_gaps(10);
  tb_panel_timing(4, 16, 10);
  void'(tb_dec_expect(1));
  start = tb_panel_frames();
  set_ctrl(1'b1, 1'b1, 1'b0);
  wait_panel_frames(start + 1, "the first decoded frame");
  images = '{"ppm:drawtext", "ppm:zoneplate", "ppm:lines"};
  foreach (images[index]) begin
    id = tb_src_frame(images[index], 30 + index, FaultNone, 0, 0, 0);
    void'(tb_dec_expect_frame(id, 0));
  end
  waiting_for = "ENC_FRAMES to count three frames";
  forever begin
    apb_read(RegEncFrames, status);
    if (status >= 32'(enc_count + 3)) break;
    wait_cycles(PollCycles);
  end
  void'(tb_check_memory(id));
  expect_true("every frame was reconstructed", tb_enc_pending() == 0);
  enc_count += 3;
  start = tb_panel_frames();
  wait_panel_frames(start + 2, "two frames after the last encode");
  set_ctrl(1'b1, 1'b0, 1'b0);
  wait_status_clear(StatusDecBusy, "DEC_BUSY to clear");
  expect_true("the last decoded frame shows the last encoded frame", tb_dec_last_newest() == 1);
  expect_register(RegDecFrames, tb_panel_frames() - dec_base);
endtask

// =============================================================================
// Format changes held whatever DEC_EN does
// =============================================================================

// Waits until every write below row_end has its response and a write at or
// above it has been issued. The memory model answers writes in order.
task automatic wait_first_row_written(input logic [31:0] row_end);
  logic [31:0] open_writes[$];
  bit          later;
  later = 1'b0;
  waiting_for = "slice row 0 written and slice row 1 started";
  forever begin
    @(posedge clk);
    if (m_axi_bvalid && m_axi_bready) void'(open_writes.pop_front());
    if (m_axi_awvalid && m_axi_awready) begin
      open_writes.push_back(m_axi_awaddr);
      if (m_axi_awaddr >= row_end) later = 1'b1;
    end
    if (later && (open_writes.size() == 0 || open_writes[0] >= row_end)) break;
  end
endtask

task automatic wait_read_between(input logic [31:0] low, input logic [31:0] high,
                                 input string what);
  waiting_for = what;
  do
    @(posedge clk);
  while (!(m_axi_arvalid && m_axi_arready && m_axi_araddr >= low && m_axi_araddr < high));
endtask

// Polls STATUS and then IRQ_STATUS until ENC_DONE of frame id. A STATUS read
// ahead of an IRQ_STATUS read without ENC_DONE was taken before the commit,
// so it must show FMT_HOLD and no decoder frame.
task automatic poll_until_committed(input int id);
  logic [31:0] status;
  logic [31:0] events;
  int          early_starts;
  int          hold_gaps;
  early_starts = 0;
  hold_gaps = 0;
  waiting_for = $sformatf("ENC_DONE of frame %0d", id);
  forever begin
    apb_read(RegStatus, status);
    read_irq(events);
    if (events[IrqEncDone]) break;
    early_starts += int'(status[StatusDecBusy]);
    hold_gaps += int'(!status[StatusFmtHold]);
  end
  expect_true($sformatf(
              "frame %0d: DEC_BUSY seen in %0d polls before it committed", id, early_starts),
              early_starts == 0);
  expect_true($sformatf("frame %0d: FMT_HOLD clear in %0d polls before it committed", id, hold_gaps
              ), hold_gaps == 0);
  check_encoded(id);
endtask

// Polls STATUS until the SOF of frame id is taken. Every read that ends
// with the SOF still held must show FMT_HOLD. The running decoder frame,
// output frame start + 1, must have left its last beat before the take.
task automatic poll_until_taken(input int id, input int start);
  logic [31:0] status;
  int          gaps;
  int          taken;
  gaps = 0;
  waiting_for = $sformatf("the held SOF of frame %0d", id);
  forever begin
    apb_read(RegStatus, status);
    if (tb_src_frame_cycle(id, 0) >= 0) break;
    gaps += int'(!status[StatusFmtHold]);
  end
  expect_true($sformatf("frame %0d: FMT_HOLD clear in %0d polls while its SOF was held", id, gaps),
              gaps == 0);
  taken = tb_src_frame_cycle(id, 0);
  wait_panel_frames(start + 1, "the decoder's frame");
  expect_true(
      $sformatf(
      "SOF taken at cycle %0d, the decoder's last beat at cycle %0d", taken, tb_dec_frame_cycle(1)),
      taken > tb_dec_frame_cycle(1));
endtask

// Lets the decoder run two frames past the commit, then stops it.
task automatic decode_after_change();
  int start;
  start = tb_panel_frames();
  wait_panel_frames(start + 2, "two frames after the change");
  set_ctrl(1'b1, 1'b0, 1'b0);
  wait_status_clear(StatusDecBusy, "DEC_BUSY to clear");
  expect_true("the last decoded frame has the new format", tb_dec_last_newest() == 1);
  expect_register(RegDecFrames, tb_panel_frames() - dec_base);
  expect_register(RegStatus, 32'h0, 32'h1 << StatusFmtHold);
endtask

// DEC_EN is set while a format change is written, once slice row 0 of the
// new layout is complete and row 1 has started. Slice row 0 of the committed
// layout covers both, so only the new frame may be decoded.
task automatic test_format_dec_en_late();
  tb_cfg_t        old_format;
  tb_cfg_t        new_format;
  logic    [31:0] status;
  int             id;
  old_format = cfg_make(64, 12, 64, 12, 0, 8, 32'h0010_0000);
  new_format = cfg_make(64, 24, 64, 6, 0, 8, 32'h0010_0000);
  configure(old_format);
  encode_image("ppm:testsrc");

  configure(new_format);
  clear_irq();
  tb_src_gaps(75);
  id = tb_src_frame("ppm:zoneplate", 51, FaultNone, 0, 0, 0);
  void'(tb_dec_expect_frame(id, 1));
  wait_first_row_written(new_format.fm_base + 32'(tb_cfg_slice_bytes()));
  set_ctrl(1'b1, 1'b1, 1'b0);
  apb_read(RegStatus, status);
  void'(expect_equal(
      "STATUS with the change half written",
      status & 32'hB,
      (32'h1 << StatusEncBusy) | (32'h1 << StatusFmtHold)
  ));
  poll_until_committed(id);
  tb_src_gaps(0);
  decode_after_change();
endtask

// A format change is sent while the decoder reads slice row 1 of eight, and
// DEC_EN is cleared 30 clocks after its SOF, or (early set) just before it.
// The SOF must wait for the decoder's last beat, and the decoder must not
// start again until the change has committed.
task automatic test_format_dec_en_clear(input bit early);
  tb_cfg_t        old_format;
  tb_cfg_t        new_format;
  logic    [31:0] status;
  int             start;
  int             id;
  old_format = cfg_make(1920, 16, 1920, 2, 0, 8, 32'h0010_0000);
  new_format = cfg_make(1920, 16, 1920, 16, 0, 8, 32'h0010_0000);
  configure(old_format);
  encode_image("ppm:testsrc");

  // The decoder runs at a third of the output rate.
  tb_panel_timing(0, 0, 67);
  void'(tb_dec_expect(1));
  start = tb_panel_frames();
  set_ctrl(1'b0, 1'b1, 1'b0);
  wait_read_between(old_format.fm_base + 32'(tb_cfg_slice_bytes()),
                    old_format.fm_base + 32'(2 * tb_cfg_slice_bytes()), "a read of slice row 1");

  configure(new_format);
  clear_irq();
  set_ctrl(1'b1, !early, 1'b0);
  id = tb_src_frame("ppm:drawtext", early ? 53 : 52, FaultNone, 0, 0, 0);
  wait_cycles(30);
  if (!early) set_ctrl(1'b1, 1'b0, 1'b0);
  wait_cycles(20);
  apb_read(RegStatus, status);
  void'(expect_equal(
      "STATUS with the SOF held",
      status,
      (32'h1 << StatusDecBusy) | (32'h1 << StatusCfgOk) | (32'h1 << StatusFmtHold)
  ));
  poll_until_taken(id, start);
  tb_panel_timing(4, 16, 0);
  void'(tb_dec_expect_frame(id, 1));
  set_ctrl(1'b1, 1'b1, 1'b0);
  poll_until_committed(id);
  decode_after_change();
endtask

// The decoder's frame waits at its first beat when a wider frame is sent.
// STATUS must show FMT_HOLD while the SOF is held.
task automatic test_format_hold_status();
  tb_cfg_t        old_format;
  tb_cfg_t        new_format;
  logic    [31:0] status;
  int             start;
  int             id;
  old_format = cfg_make(64, 6, 64, 6, 0, 8, 32'h0010_0000);
  new_format = cfg_make(128, 6, 64, 6, 0, 8, 32'h0010_0000);
  configure(old_format);
  encode_image("ppm:testsrc");

  tb_panel_timing(0, 0, 100);
  void'(tb_dec_expect(1));
  start = tb_panel_frames();
  set_ctrl(1'b0, 1'b1, 1'b0);
  wait_cycles(400);
  expect_register(RegStatus, (32'h1 << StatusDecBusy) | (32'h1 << StatusCfgOk));

  configure(new_format);
  clear_irq();
  set_ctrl(1'b1, 1'b1, 1'b0);
  id = tb_src_frame("ppm:lines", 54, FaultNone, 0, 0, 0);
  void'(tb_dec_expect_frame(id, 0));
  wait_cycles(50);
  apb_read(RegStatus, status);
  void'(expect_equal(
      "STATUS with the SOF held",
      status,
      (32'h1 << StatusDecBusy) | (32'h1 << StatusCfgOk) | (32'h1 << StatusFmtHold)
  ));
  expect_true("the held SOF was not taken", tb_src_frame_cycle(id, 0) < 0);
  tb_panel_timing(4, 16, 0);
  poll_until_taken(id, start);
  poll_until_committed(id);
  decode_after_change();
endtask

// =============================================================================
// Decoder waits at slice rows the encoder holds
// =============================================================================

int dec_wait_clear_since = 0;

// Reads IRQ_STATUS. A DEC_WAIT that is set goes to the slice-row monitor
// with the clocks since the bit last read clear, and is cleared.
task automatic poll_dec_wait(output logic [31:0] status);
  int seen;
  read_irq(status);
  seen = tb_cycle();
  if (status[IrqDecWait]) begin
    tb_rows_wait(dec_wait_clear_since, seen);
    clear_irq(32'h1 << IrqDecWait);
    dec_wait_clear_since = tb_cycle();
  end else begin
    dec_wait_clear_since = seen;
  end
endtask

// Starts the decoder back to back on the committed frame and the monitor.
task automatic start_watched_decoder();
  int start;
  void'(tb_dec_expect(1));
  clear_irq();
  tb_rows_watch(1);
  dec_wait_clear_since = tb_cycle();
  start = tb_panel_frames();
  set_ctrl(1'b1, 1'b1, ctrl_value[CtrlPartial]);
  wait_panel_frames(start + 1, "the first decoded frame");
endtask

// Polls DEC_WAIT until ENC_DONE of frame id and two decoded frames after it,
// then stops the decoder and returns the rows it waited at.
task automatic finish_watched_decoder(input int id, output int waited);
  logic [31:0] status;
  int          start;
  waiting_for = $sformatf("ENC_DONE of frame %0d", id);
  do poll_dec_wait(status); while (!status[IrqEncDone]);
  check_encoded(id);
  start = tb_panel_frames();
  waiting_for = "two frames after the encode";
  while (tb_panel_frames() < start + 2) poll_dec_wait(status);
  set_ctrl(1'b1, 1'b0, ctrl_value[CtrlPartial]);
  waiting_for = "DEC_BUSY to clear";
  do begin
    poll_dec_wait(status);
    apb_read(RegStatus, status);
  end while (status[StatusDecBusy]);
  poll_dec_wait(status);
  waited = tb_rows_check();
  tb_rows_watch(0);
  expect_true("the last decoded frame shows the new frame", tb_dec_last_newest() == 1);
  expect_register(RegDecFrames, tb_panel_frames() - dec_base);
  expect_register(RegStatus, 32'h0,
                  (32'h1 << StatusEncBusy) | (32'h1 << StatusDecBusy) | (32'h1 << StatusFmtHold));
  read_irq(status);
  void'(expect_equal(
      "IRQ_STATUS after the decoder stopped", status, (32'h1 << IrqEncDone) | (32'h1 << IrqDecDone)
  ));
endtask

// The decoder runs frame after frame while new frames are written. Every
// read must keep the slice-row order, every DEC_WAIT must name a row the
// encoder held and end with its completion, and every output stall must
// come with a DEC_WAIT.
task automatic test_dec_wait();
  tb_cfg_t        cfg;
  tb_cfg_t        window;
  logic    [31:0] status;
  int             id;
  int             waited;
  int             start;
  cfg = cfg_make(256, 64, 128, 16, 0, 8, 32'h0011_0000);
  configure(cfg);
  encode_image("ppm:testsrc");
  tb_panel_timing(0, 0, 0);

  // A full frame taken slowly, which the decoder laps
  tb_note("a full frame with 70 % input gaps");
  start_watched_decoder();
  tb_src_gaps(70);
  id = tb_src_frame("ppm:zoneplate", 41, FaultNone, 0, 0, 0);
  void'(tb_dec_expect_frame(id, 0));
  finish_watched_decoder(id, waited);
  expect_true($sformatf("the decoder waited at a slice row (%0d rows)", waited), waited > 0);

  // A full frame at full speed while output gaps slow the decoder
  tb_note("a full frame without input gaps and 30 % output gaps");
  tb_src_gaps(0);
  tb_panel_timing(0, 0, 30);
  start_watched_decoder();
  id = tb_src_frame("ppm:drawtext", 42, FaultNone, 0, 0, 0);
  void'(tb_dec_expect_frame(id, 0));
  finish_watched_decoder(id, waited);
  tb_panel_timing(0, 0, 0);

  // One slice of slice row 1, taken slowly from slice row 2 of a decoded
  // frame on, so the next frame reaches row 1 while the encoder holds it. The
  // other slice of that row is read only after the window completes, and no
  // other row is waited at.
  tb_note("a one-slice window in slice row 1 with 85 % input gaps");
  window = cfg;
  window.partial = 1'b1;
  window.col0 = 1;
  window.col1 = 1;
  window.row0 = 1;
  window.row1 = 1;
  configure(window);
  start_watched_decoder();
  waiting_for = "slice row 2 of a decoded frame";
  while (tb_panel_busy()) @(posedge clk);
  while (!tb_panel_busy()) @(posedge clk);
  wait_cycles(cfg.frame_w / 4 * 5 * cfg.slice_h / 2);
  tb_src_gaps(85);
  id = tb_src_frame("ppm:lines", 43, FaultNone, 0, 0, 0);
  void'(tb_dec_expect_frame(id, 0));
  finish_watched_decoder(id, waited);
  expect_true($sformatf("the decoder waited at the window's row (%0d rows)", waited), waited > 0);
  tb_src_gaps(0);

  // The decoder alone never waits and never stalls.
  tb_note("the decoder alone");
  window.partial = 1'b0;
  configure(window);
  void'(tb_dec_expect(1));
  clear_irq();
  tb_rows_watch(1);
  dec_wait_clear_since = tb_cycle();
  start = tb_panel_frames();
  set_ctrl(1'b0, 1'b1, 1'b0);
  waiting_for = "two frames of the decoder alone";
  while (tb_panel_frames() < start + 2) poll_dec_wait(status);
  set_ctrl(1'b0, 1'b0, 1'b0);
  wait_status_clear(StatusDecBusy, "DEC_BUSY to clear");
  expect_true("no DEC_WAIT without the encoder", tb_rows_check() == 0);
  tb_rows_watch(0);
  expect_register(RegIrqStatus, 32'h1 << IrqDecDone);
endtask

// =============================================================================
// Throughput
// =============================================================================

task automatic throughput(input tb_cfg_t cfg, input string image);
  logic [31:0] status;
  int          id;
  int          beats;
  int          first;
  int          last;
  real         rate;
  tb_src_gaps(0);
  tb_panel_timing(0, 0, 0);
  tb_axi_timing(40, 0, 0, 0, 0);
  beats = cfg.frame_w * cfg.frame_h / 4;
  cycle_limit = cycle + 20 * beats + 200_000;
  configure(cfg);
  clear_irq();
  id = tb_src_frame(image, 21, FaultNone, 0, 0, 0);
  enable_encoder();
  wait_irq(32'h1 << IrqEncDone, "ENC_DONE of the full frame", 20 * beats, status);
  check_encoded(id);
  first = tb_src_frame_cycle(id, 0);
  last  = tb_src_frame_cycle(id, 1);
  rate  = 4.0 * real'(beats) / real'(last - first + 1);
  $display(
      "throughput: encoder %0.5f pixels per clock, %0dx%0d, slices %0dx%0d, %0d bpp, %0d beats in %0d clocks",
      rate, cfg.frame_w, cfg.frame_h, cfg.slice_w, cfg.slice_h, cfg.bpp, beats, last - first + 1);
  tb_src_stall_report();
  expect_true($sformatf("encoder sustains four pixels per clock (%0.5f)", rate),
              last - first + 1 == beats);

  tb_panel_starve_report();
  decode(1);
  tb_panel_starve_report();
  first = tb_dec_frame_cycle(0);
  last  = tb_dec_frame_cycle(1);
  rate  = 4.0 * real'(beats) / real'(last - first + 1);
  $display(
      "throughput: decoder %0.5f pixels per clock, %0dx%0d, slices %0dx%0d, %0d bpp, %0d beats in %0d clocks",
      rate, cfg.frame_w, cfg.frame_h, cfg.slice_w, cfg.slice_h, cfg.bpp, beats, last - first + 1);
  expect_true($sformatf("decoder sustains four pixels per clock (%0.5f)", rate),
              last - first + 1 == beats);
endtask

// Noise that costs transform and DPCM close to the cost cap, so the early
// blocks of every slice fill most of the write channel. The model's coding
// of the frame, which the memory check holds the design to, must put blocks
// at 7/8 of the cap or more.
import "DPI-C" function int tb_cap_blocks(
  input string spec,
  input int    seed
);

task automatic throughput_cap(input tb_cfg_t cfg);
  int near;
  cfg.qp_init = 14;
  configure(cfg);
  near = tb_cap_blocks("ppm:capnoise10", 21);
  expect_true($sformatf("the noise codes %0d blocks near the cost cap", near), near > 0);
  throughput(cfg, "ppm:capnoise10");
endtask

// =============================================================================
// Decoder on memory filled by other means
// =============================================================================

task automatic decode_loaded(input tb_cfg_t cfg, input string image, input int load_mask,
                             input int want_modes);
  int modes;
  configure(cfg);
  commit();
  modes = tb_mem_load(image, 5, load_mask);
  expect_true($sformatf(
              "the loaded image uses modes 0x%02h, expected 0x%02h at least", modes, want_modes),
              (modes & want_modes) == want_modes);
  decode(2);
endtask

task automatic test_decode_full();
  decode_loaded(cfg_make(256, 64, 128, 16, 0, 8, 32'h0009_0000), "ppm:testsrc", MaskAll,
                MaskTransform | MaskDpcm | MaskBp | MaskMidpoint);
  decode_loaded(cfg_make(256, 64, 128, 8, 0, 6, 32'h000A_0000), "ppm:drawtext", MaskAll,
                MaskTransform | MaskDpcm | MaskBp);
  if (SCH_HAS_10BIT != 0)
    decode_loaded(cfg_make(256, 64, 96, 4, 1, 10, 32'h000B_0000), "ppm:gradients10", MaskAll,
                  MaskTransform | MaskDpcm);
endtask

// Frames of midpoint and flat/two-color blocks, corrupted in memory, each
// decoded against the model's decoding of the same image and followed by the
// clean frame. With anywhere clear only the Y, Co and Cg slots are touched,
// which leaves every block's mode and length as it was. With anywhere set the
// header slots are hit too, and one case fills a slice with escape codes,
// so PARSE_OVERRUN must be raised at least once.
task automatic test_corrupt(input bit anywhere);
  tb_cfg_t        list     [$];
  string          kinds    [5];
  logic    [31:0] status;
  int             flags;
  int             overruns;
  int             changed;
  int             seed;
  kinds = '{
      "bit flips",
      "runs of random bytes",
      "substreams cut at a slot",
      "slices of random bytes",
      "a slice of ones after a zero header slot"
  };
  list.push_back(cfg_make(256, 64, 128, 16, 0, 8, 32'h0013_0000));
  list.push_back(cfg_make(256, 64, 128, 8, 0, 6, 32'h0014_0000));
  if (SCH_HAS_10BIT != 0) list.push_back(cfg_make(256, 64, 96, 4, 1, 10, 32'h0015_0000));
  overruns = 0;
  foreach (list[index]) begin
    configure(list[index]);
    commit();
    for (int kind = 0; kind < (anywhere ? 5 : 4); kind++) begin
      seed = int'($urandom());
      void'(tb_mem_load("ppm:testsrc", seed, MaskMidpoint | MaskFlat));
      changed = tb_mem_corrupt(kind, kind == 0 ? 40 : 3, seed, !anywhere);
      flags   = tb_dec_expect(1);
      overruns += flags & 1;
      tb_note($sformatf(
              "%0d bpp: %s, %0d bytes changed, model overrun %0d",
              list[index].bpp,
              kinds[kind],
              changed,
              flags & 1
              ));
      expect_true($sformatf("%s changed the memory", kinds[kind]), changed > 0);
      if (kind == 4) expect_true("the model overruns on a slice of escape codes", flags[0]);
      decode_expected(1, flags);

      // The clean frame again
      void'(tb_mem_load("ppm:testsrc", seed, MaskMidpoint | MaskFlat));
      decode(1);
      read_irq(status);
      expect_true("PARSE_OVERRUN stays clear for the clean frame", !status[IrqParseOverrun]);
    end
  end
  if (anywhere)
    expect_true($sformatf("PARSE_OVERRUN was raised (%0d frames)", overruns), overruns > 0);
  else expect_true("no corruption of the component slots overran", overruns == 0);
endtask

// Transform and DPCM frames at 10 bits with groups of Y, Co or Cg rewritten
// as escape codes of the largest value, which leave k of 12 or 13 in the
// block column, and the group of the block below rewritten with values of
// 2^14 or more at that k. Each frame is decoded against the model's decoding
// of the same memory and followed by the clean frame.
import "DPI-C" function int tb_mem_corrupt_wide(
  input int amount,
  input int seed
);

task automatic test_corrupt_wide();
  tb_cfg_t        cfg;
  string          images [2];
  logic    [31:0] status;
  int             modes;
  int             wide;
  int             flags;
  int             seed;
  if (SCH_HAS_10BIT == 0) begin
    tb_fail("corrupt_wide needs the build with 10-bit samples");
    return;
  end
  images = '{"ppm:gradients10", "ppm:capnoise10"};
  cfg = cfg_make(256, 64, 96, 4, 1, 10, 32'h0016_0000);
  cfg.qp_init = 14;
  configure(cfg);
  commit();
  for (int round = 0; round < 6; round++) begin
    seed  = int'($urandom());
    modes = tb_mem_load(images[round%2], seed, MaskTransform | MaskDpcm);
    expect_true($sformatf("%s loads transform or DPCM blocks (modes 0x%02h)", images[round%2], modes
                ), (modes & (MaskTransform | MaskDpcm)) != 0);
    wide  = tb_mem_corrupt_wide(8, seed);
    flags = tb_dec_expect(1);
    tb_note($sformatf(
            "%s: %0d blocks with levels wider than 14 bits, model overrun %0d",
            images[round%2],
            wide,
            flags & 1
            ));
    expect_true($sformatf("the corruption reaches levels wider than 14 bits (%0d blocks)", wide),
                wide > 0);
    decode_expected(1, flags);

    // The clean frame again
    void'(tb_mem_load(images[round%2], seed, MaskTransform | MaskDpcm));
    decode(1);
    read_irq(status);
    expect_true("PARSE_OVERRUN stays clear for the clean frame", !status[IrqParseOverrun]);
  end
endtask

task automatic test_bp_unsupported();
  // Transform and DPCM are left out, so the test looks at block prediction.
  decode_loaded(cfg_make(256, 64, 128, 16, 0, 8, 32'h000C_0000), "ppm:testsrc",
                MaskBp | MaskMidpoint | MaskFlat, MaskBp);
endtask

// =============================================================================
// Decoder rate on memory filled by the model
// =============================================================================

import "DPI-C" function int tb_mem_load_wave(
  input int mask,
  input int fx_milli,
  input int fy_milli,
  input int offset
);

// Memory holds the model's coding of a wave image (frequencies fx and fy in
// thousandths) at QP_INIT qp, and the decoder alone runs one frame into a
// panel that is always ready. Every pixel is checked, and every clock from
// the first beat to the last must carry a beat.
task automatic decode_rate(input tb_cfg_t cfg, input int qp = 4, input int fx_milli = 200,
                           input int fy_milli = 280, input int offset = 84);
  int  beats;
  int  modes;
  int  gaps;
  int  first;
  int  last;
  real rate;
  tb_src_gaps(0);
  tb_panel_timing(0, 0, 0);
  tb_axi_timing(40, 0, 0, 0, 0);
  beats = cfg.frame_w * cfg.frame_h / 4;
  cycle_limit = cycle + 20 * beats + 200_000;
  cfg.qp_init = qp;
  configure(cfg);
  commit();
  modes = tb_mem_load_wave(MaskAll, fx_milli, fy_milli, offset);
  expect_true($sformatf("the wave image codes modes 0x%02h", modes), modes != 0);

  decode(1);
  first = tb_dec_frame_cycle(0);
  last  = tb_dec_frame_cycle(1);
  rate  = 4.0 * real'(beats) / real'(last - first + 1);
  $display(
      "decoder rate: %0.5f pixels per clock, %0dx%0d, slices %0dx%0d, %0d bpp, %0d beats in %0d clocks",
      rate, cfg.frame_w, cfg.frame_h, cfg.slice_w, cfg.slice_h, cfg.bpp, beats, last - first + 1);
  gaps = tb_panel_gaps();
  expect_true($sformatf("decoder output has no gap from the first beat to the last (%0d gaps)", gaps
              ), gaps == 0);
  expect_true($sformatf("decoder sustains four pixels per clock (%0.5f)", rate),
              last - first + 1 == beats);
endtask

// =============================================================================
// Decoder rate over many geometries
// =============================================================================

import "DPI-C" function int tb_mem_load_noise(
  input int mask,
  input int swing_milli,
  input int seed
);

import "DPI-C" function int tb_mem_load_tile_pair(
  input int mask,
  input int swing_a,
  input int swing_b,
  input int seed
);

localparam int RateWave = 0;
localparam int RateNoise = 1;
localparam int RateTilePair = 2;

// One frame of a wave (p0, p1 and p2 are fx, fy and offset), noise (p0 is
// the swing and p1 the seed) or tile pair (p0 and p1 are the swings and p2
// the seed) image, coded by the model into memory and decoded alone as in
// decode_rate. The frame passes only when every clock from the first beat to
// the last carries a beat.
task automatic rate_frame(input string label, input tb_cfg_t cfg, input int kind, input int p0,
                          input int p1, input int p2);
  string image;
  string geometry;
  string format;
  string measured;
  int    beats;
  int    modes;
  int    gaps;
  int    clocks;
  int    spr;
  int    last_w;
  real   rate;
  tb_src_gaps(0);
  tb_panel_timing(0, 0, 0);
  tb_axi_timing(40, 0, 0, 0, 0);
  beats = cfg.frame_w * cfg.frame_h / 4;
  cycle_limit = cycle + 20 * beats + 200_000;
  spr = (cfg.frame_w + cfg.slice_w - 1) / cfg.slice_w;
  last_w = cfg.frame_w - (spr - 1) * cfg.slice_w;
  case (kind)
    RateWave:  image = $sformatf("wave %0d/1000 %0d/1000 offset %0d", p0, p1, p2);
    RateNoise: image = $sformatf("noise swing %0d/1000 seed %0d", p0, p1);
    default:   image = $sformatf("tile pair swings %0d and %0d/1000 seed %0d", p0, p1, p2);
  endcase
  geometry =
      $sformatf("%0dx%0d, slices %0dx%0d", cfg.frame_w, cfg.frame_h, cfg.slice_w, cfg.slice_h);
  geometry = $sformatf("%s, %0d per row, last %0d wide", geometry, spr, last_w);
  format = $sformatf("%0d bpp, QP_INIT %0d, base 0x%08h", cfg.bpp, cfg.qp_init, cfg.fm_base);
  tb_note($sformatf("%s: %s, %s, %s", label, geometry, format, image));

  configure(cfg);
  commit();
  expect_true($sformatf("%s: the model takes the configuration as legal", label),
              tb_cfg_legal() != 0);
  expect_register(RegStatus, 32'h1 << StatusCfgOk, 32'h1 << StatusCfgOk);
  case (kind)
    RateWave:  modes = tb_mem_load_wave(MaskAll, p0, p1, p2);
    RateNoise: modes = tb_mem_load_noise(MaskAll, p0, p1);
    default:   modes = tb_mem_load_tile_pair(MaskAll, p0, p1, p2);
  endcase
  expect_true($sformatf("%s: the image codes modes 0x%02h", label, modes), modes != 0);

  decode(1);
  clocks = tb_dec_frame_cycle(1) - tb_dec_frame_cycle(0) + 1;
  rate   = 4.0 * real'(beats) / real'(clocks);
  $display("decoder rate: %s: %0.5f pixels per clock, %0d beats in %0d clocks, %s, %s, %s", label,
           rate, beats, clocks, geometry, format, image);
  gaps = tb_panel_gaps();
  measured = $sformatf("%0d gaps, %0d beats in %0d clocks", gaps, beats, clocks);
  expect_true(
      $sformatf(
      "%s: decoder output runs at one beat per clock from the first beat (%s)", label, measured),
      gaps == 0 && clocks == beats);
endtask

// Random frames until budget beats have been decoded. Half of them lie near
// the reported frames (10 bpp, 3 to 5 slices of 64 to 200 pixels and a last
// slice of 1 to 7 blocks, the smallest slice heights, low waves, QP_INIT 4
// to 8, 24 slice rows or more). The others take 2 to 30 slices per row,
// mostly with a short last slice, every rate, QP_INIT over its range, and
// low waves beside images that make blocks expensive (noise, high-frequency
// waves, QP_INIT 0).
task automatic test_dec_rate_sweep(input int budget);
  tb_cfg_t cfg;
  int      bpp;
  int      spr;
  int      last_w;
  int      widest;
  int      pick;
  bit      near;
  bit      short_last;
  int      fewest_rows;
  int      most_rows;
  int      kind;
  int      p0;
  int      p1;
  int      p2;
  int      frame;
  int      beats;
  frame = 0;
  beats = 0;
  while (beats < budget) begin
    // Half the frames near the reported ones, the rest anywhere
    near = $urandom_range(1) != 0;

    // Rate
    pick = $urandom_range(SCH_HAS_10BIT != 0 ? 2 : 1);
    case (pick)
      0: bpp = 6;
      1: bpp = 8;
      default: bpp = 10;
    endcase
    if (near && SCH_HAS_10BIT != 0) bpp = 10;
    cfg = cfg_reset();
    cfg.depth10 = bpp == 10;
    cfg.bpp = bpp;

    // Slices per row and widths
    pick = $urandom_range(3);
    case (pick)
      0, 1: spr = $urandom_range(2, 5);
      2: spr = $urandom_range(6, 12);
      default: spr = $urandom_range(13, 30);
    endcase
    if (near) spr = $urandom_range(3, 5);
    short_last = near || $urandom_range(4) != 0;
    last_w = short_last ? 8 * int'($urandom_range(1, 7)) : 8;
    widest = (1920 - last_w) / (spr - 1) / 8;
    if (widest > 25 && (near || $urandom_range(1) != 0)) widest = 25;
    cfg.slice_w = 8 * int'($urandom_range(8, widest));
    if (!short_last) begin
      widest = 1920 - (spr - 1) * cfg.slice_w;
      last_w = 8 * int'($urandom_range(1, (widest < cfg.slice_w ? widest : cfg.slice_w) / 8));
    end
    cfg.frame_w = (spr - 1) * cfg.slice_w + last_w;

    // Heights in slice rows, up to about 50,000 beats a frame
    cfg.slice_h = min_slice_h(cfg.slice_w, bpp);
    if ($urandom_range(1) != 0) cfg.slice_h += 2 * int'($urandom_range(1, near ? 1 : 15));
    fewest_rows = (128 + cfg.slice_h - 1) / cfg.slice_h;
    if (fewest_rows < (near ? 24 : 8)) fewest_rows = near ? 24 : 8;
    most_rows = 200_000 / (cfg.frame_w * cfg.slice_h);
    if (most_rows > 2160 / cfg.slice_h) most_rows = 2160 / cfg.slice_h;
    if (most_rows > 250) most_rows = 250;
    if (most_rows < fewest_rows) most_rows = fewest_rows;
    cfg.frame_h = cfg.slice_h * int'($urandom_range(fewest_rows, most_rows));

    cfg.qp_init = $urandom_range(2) == 0 ? 0 : int'($urandom_range(qp_max(cfg)));
    if (near) cfg.qp_init = $urandom_range(4, 8);
    cfg.fm_base = $urandom() & 32'h7FFF_FFF0;

    // Image
    kind = RateWave;
    p2 = 0;
    pick = near ? 0 : $urandom_range(3);
    case (pick)
      0: begin
        p0 = $urandom_range(150, 400);
        p1 = $urandom_range(50, 300);
        p2 = $urandom_range(127);
      end
      1: begin
        p0 = $urandom_range(800, 3000);
        p1 = $urandom_range(300, 3000);
        p2 = $urandom_range(127);
      end
      2: begin
        kind = RateNoise;
        p0   = $urandom_range(20, 300);
        p1   = $urandom_range(1000);
      end
      default: begin
        kind = RateNoise;
        p0   = 1000;
        p1   = $urandom_range(1000);
      end
    endcase
    frame++;
    beats += cfg.frame_w * cfg.frame_h / 4;
    rate_frame($sformatf("frame %0d", frame), cfg, kind, p0, p1, p2);
  end
endtask

// One directed frame, at base 0x1000_0000 unless given
task automatic rate_edge(input string label, input int frame_w, input int frame_h,
                         input int slice_w, input int slice_h, input int bpp, input int qp,
                         input int kind, input int p0, input int p1, input int p2,
                         input logic [31:0] fm_base = 32'h1000_0000);
  tb_cfg_t cfg;
  cfg = cfg_make(frame_w, frame_h, slice_w, slice_h, bpp == 10, bpp, fm_base);
  cfg.qp_init = qp;
  rate_frame(label, cfg, kind, p0, p1, p2);
endtask

// Thirty slices per row, the limit, with an 8-pixel last slice
task automatic test_dec_rate_spr30();
  rate_edge("30 slices, 10 bpp", 1864, 160, 64, 4, 10, 6, RateWave, 250, 280, 110);
  rate_edge("30 slices, 6 bpp", 1864, 156, 64, 6, 6, 0, RateWave, 1700, 900, 5);
  rate_edge("30 slices, 8 bpp", 1864, 156, 64, 6, 8, 0, RateNoise, 120, 31, 0);
endtask

// A wide slice beside an 8-pixel slice, and a new slice row every block row
task automatic test_dec_rate_spr2();
  rate_edge("1912 and 8, 8 bpp", 1920, 128, 1912, 2, 8, 0, RateNoise, 120, 32, 0);
  rate_edge("1912 and 8, 6 bpp", 1920, 128, 1912, 2, 6, 3, RateWave, 2300, 1100, 40);
  rate_edge("992 and 8, 10 bpp", 1000, 160, 992, 2, 10, 0, RateNoise, 1000, 33, 0);
  rate_edge("168 and 8, 6 bpp", 176, 600, 168, 2, 6, 6, RateWave, 350, 70, 14);
endtask

// Four and five slices per row with a last slice of 2 or 7 blocks
task automatic test_dec_rate_spr45();
  rate_edge("3x64 and 16, 10 bpp", 208, 600, 64, 4, 10, 6, RateWave, 250, 280, 110);
  rate_edge("3x120 and 56, 10 bpp", 416, 480, 120, 4, 10, 6, RateWave, 350, 70, 14);
  rate_edge("3x200 and 16, 8 bpp", 616, 240, 200, 2, 8, 0, RateNoise, 1000, 34, 0);
  rate_edge("4x64 and 56, 6 bpp", 312, 312, 64, 6, 6, 0, RateWave, 1300, 2100, 60);
  rate_edge("4x96 and 16, 8 bpp", 400, 320, 96, 4, 8, 0, RateNoise, 150, 35, 0);
  rate_edge("4x360 and 56, 10 bpp", 1496, 160, 360, 2, 10, 6, RateWave, 250, 280, 110);
endtask

// Seventeen slices of 112 pixels, whose segments at QP_INIT 0 on a fine wave
// need more lines than a window of 16 lines holds
task automatic test_dec_rate_spr17();
  rate_edge("17 slices of 112, 10 bpp", 1904, 64, 112, 16, 10, 0, RateWave, 1300, 1100, 3);
endtask

// Seven slices of 104 pixels, whose first block rows at QP_INIT 1 on a fine
// wave cost nearly the cost cap
task automatic test_dec_rate_dense_start();
  tb_cfg_t cfg;
  cfg = cfg_make(632, 286, 104, 22, 0, 8, 32'h3fbb_2a30);
  cfg.qp_init = 1;
  rate_frame("dense start", cfg, RateWave, 1585, 2728, 66);
endtask

// Frames of 1 to 3 slice rows and 4 to 16 slices per row on fine waves at
// QP_INIT 0 to 2, so that block rows are dense from the frame start
task automatic test_dec_rate_dense_rows();
  rate_edge("1656x52", 1656, 52, 104, 26, 10, 2, RateWave, 1765, 2528, 124, 32'h1100_0000);
  rate_edge("920x66", 920, 66, 112, 22, 10, 0, RateWave, 1924, 1195, 125, 32'h1200_0000);
  rate_edge("1272x18", 1272, 18, 168, 18, 10, 0, RateWave, 1200, 1561, 128, 32'h1400_0000);
  rate_edge("936x26", 936, 26, 80, 26, 10, 1, RateWave, 2438, 2598, 185, 32'h1500_0000);
  rate_edge("1040x32", 1040, 32, 80, 16, 8, 1, RateWave, 1535, 1441, 70, 32'h1600_0000);
  rate_edge("384x66", 384, 66, 72, 22, 10, 0, RateWave, 2351, 2029, 9, 32'h1000_0000);
  rate_edge("480x72", 480, 72, 136, 24, 10, 1, RateWave, 975, 2628, 199, 32'h1300_0000);
endtask

// Frames of two to four slice columns, some with an 8-pixel last slice, whose
// slices are tall enough for several block rows near the cost cap in turn
task automatic test_dec_rate_dense_narrow();
  rate_edge("128x80 of 64x40", 128, 80, 64, 40, 10, 0, RateWave, 2351, 2029, 9);
  rate_edge("128x160 of 64x80", 128, 160, 64, 80, 10, 0, RateWave, 1924, 1195, 125);
  rate_edge("72x80 of 64x40", 72, 80, 64, 40, 10, 0, RateWave, 2351, 2029, 9);
  rate_edge("72x160 of 64x80", 72, 160, 64, 80, 10, 0, RateWave, 2438, 2598, 185);
  rate_edge("136x80 of 128x40", 136, 80, 128, 40, 10, 0, RateWave, 2351, 2029, 9);
  rate_edge("136x160 of 128x80", 136, 160, 128, 80, 10, 1, RateWave, 1765, 2528, 124);
  rate_edge("192x80 of 64x40", 192, 80, 64, 40, 10, 0, RateWave, 2351, 2029, 9);
  rate_edge("256x80 of 128x40", 256, 80, 128, 40, 10, 0, RateWave, 1924, 1195, 125);
  rate_edge("128x80 of 64x40, 8 bpp", 128, 80, 64, 40, 8, 0, RateWave, 2351, 2029, 9);
  rate_edge("128x160 of 64x80, finer wave", 128, 160, 64, 80, 10, 0, RateWave, 2438, 2598, 185);
  rate_edge("128x320 of 64x160", 128, 320, 64, 160, 10, 0, RateWave, 1924, 1195, 125);
  rate_edge("200x120 of 64x60", 200, 120, 64, 60, 10, 0, RateWave, 1765, 2528, 124);
endtask

// Eight random frames on fine waves at QP_INIT 0 to 2, of 1 to 3 slice rows,
// slices 64 to 240 pixels wide and up to 32 lines high. Half of them lie near
// the frames of dec_rate_dense_rows (10 bpp, at most 1280 pixels wide, slices
// of 64 to 136 pixels and 14 lines or more). The others take every rate and
// 200 to 1920 pixels, half of them at most 640.
task automatic test_dec_rate_dense_sweep();
  tb_cfg_t cfg;
  bit      near;
  int      bpp;
  int      pick;
  int      widest;
  int      lowest;
  int      fx;
  int      fy;
  int      offset;
  for (int frame = 1; frame <= 8; frame++) begin
    near = $urandom_range(1) != 0 && SCH_HAS_10BIT != 0;

    // Rate
    pick = $urandom_range(SCH_HAS_10BIT != 0 ? 2 : 1);
    case (pick)
      0: bpp = 6;
      1: bpp = 8;
      default: bpp = 10;
    endcase
    if (near) bpp = 10;
    cfg = cfg_reset();
    cfg.depth10 = bpp == 10;
    cfg.bpp = bpp;

    // Widths
    if (near) widest = 160;
    else widest = $urandom_range(1) != 0 ? 80 : 240;
    cfg.frame_w = 8 * int'($urandom_range(25, widest));
    widest = near ? 17 : 30;
    if (widest > cfg.frame_w / 8) widest = cfg.frame_w / 8;
    cfg.slice_w = 8 * int'($urandom_range(8, widest));

    // Heights
    lowest = min_slice_h(cfg.slice_w, bpp);
    if (near) lowest = 14;
    cfg.slice_h = lowest + 2 * int'($urandom_range((32 - lowest) / 2));
    cfg.frame_h = cfg.slice_h * int'($urandom_range(1, 3));

    cfg.qp_init = $urandom_range(2);
    cfg.fm_base = $urandom() & 32'h7FFF_FFF0;

    // Image
    fx = $urandom_range(900, 2800);
    fy = $urandom_range(900, 2800);
    offset = $urandom_range(255);
    rate_frame($sformatf("frame %0d", frame), cfg, RateWave, fx, fy, offset);
  end
endtask

// Sets QP_i of every QP table entry to qp with the reset thresholds, or the
// whole reset table for qp below 0, in the registers and the model
task automatic set_qp_table(input int qp);
  logic [31:0] word;
  for (int index = 0; index < QpTableEntries; index++) begin
    word = reg_reset(RegQpTable + 12'(4 * index), SCH_HAS_10BIT != 0, SCH_HAS_BP != 0);
    if (qp >= 0) word[20:16] = 5'(qp);
    write_qp_entry(index, word);
  end
endtask

// Frames of 17 and 18 slices of 112 and 104 pixels at 10 bpp, QP_INIT 0 and
// a QP table of zeros, on tile pairs whose block rows stay near the cost cap
// for many rows. The read demand of the densest rows is noted for each
// frame.
task automatic test_dec_rate_cap_rows();
  logic [11:0] address;

  set_qp_table(0);
  rate_edge("17 slices of 112x160", 1904, 160, 112, 160, 10, 0, RateTilePair, 15, 115, 1);
  rate_edge("17 slices of 112x240, two slice rows", 1904, 480, 112, 240, 10, 0, RateTilePair, 15,
            130, 78);
  rate_edge("18 slices of 104x480", 1872, 480, 104, 480, 10, 0, RateTilePair, 15, 130, 78);

  // Reset table back in the registers, the model and the committed set
  set_qp_table(-1);
  commit();
  for (int index = 0; index < QpTableEntries; index++) begin
    address = RegQpTable + 12'(4 * index);
    expect_register(address, reg_reset(address, SCH_HAS_10BIT != 0, SCH_HAS_BP != 0));
  end
endtask

// =============================================================================
// Back-to-back decoding with paced read data
// =============================================================================

// Clocks that one frame may take to start or to complete: four times its
// slice regions read at the paced share of the clocks with the latency on
// every beat, and its output at half rate with the line blanking.
function automatic int paced_frame_limit(tb_cfg_t cfg, int latency, int on, int off,
                                         int line_blank);
  int read_beats;
  read_beats = tb_cfg_slices() * tb_cfg_slice_bytes() / 16;
  return 4 * (read_beats * (on + off + latency) / on + cfg.frame_w * cfg.frame_h / 2 +
              cfg.frame_h * line_blank) + 20_000;
endfunction

localparam int ReadQuietClocks = 200;

// Decodes frames back to back with DEC_EN held until the last one starts.
// Each frame is checked as it completes: its pixels against the model,
// DEC_DONE raised (and cleared for the next frame) and DEC_FRAMES. A frame
// that does not start (no SOF on m_axis) or does not complete within limit
// clocks fails the test with its number. The block is then reset, so the
// next case still runs.
task automatic decode_back_to_back(input string label, input int frames, input int limit,
                                   input int flags, output bit stopped);
  logic  [31:0] status;
  string        step;
  int           start;
  int           matched;
  int           deadline;
  int           reads;
  int           beats;
  int           quiet;
  int           open;
  int           first;
  int           last;
  int           count;
  bit           reached;
  stopped = 1'b0;
  clear_irq((32'h1 << IrqDecDone) | (32'h1 << IrqParseOverrun) | (32'h1 << IrqBpUnsupported));
  start = tb_panel_frames();
  matched = tb_checks(CheckOutputFrames);
  cycle_limit = cycle + 2 * frames * limit + 100_000;
  set_ctrl(ctrl_value[CtrlEncEn], 1'b1, ctrl_value[CtrlPartial]);

  for (int frame = 1; frame <= frames; frame++) begin
    for (int phase = 0; phase < 2; phase++) begin
      step        = phase == 0 ? "start" : "complete";
      deadline    = cycle + limit;
      reads       = tb_axi_stat(StatAr);
      beats       = tb_axi_stat(StatReadBeats);
      waiting_for = $sformatf("%s: frame %0d of %0d to %s", label, frame, frames, step);
      forever begin
        reached = tb_panel_frames() >= start + frame || (phase == 0 && tb_panel_busy() != 0);
        if (reached || cycle >= deadline) break;
        @(posedge clk);
      end
      if (!reached) begin
        reads = tb_axi_stat(StatAr) - reads;
        beats = tb_axi_stat(StatReadBeats) - beats;
        open  = tb_axi_stat(StatReadsOpen);
        tb_fail($sformatf(
                "watchdog: %s: frame %0d of %0d did not %s within %0d cycles with DEC_EN set, %0d read bursts and %0d read beats in that time, %0d reads open",
                label,
                frame,
                frames,
                step,
                limit,
                reads,
                beats,
                open
                ));
        stopped = 1'b1;
        restart();
        waiting_for = "the test";
        return;
      end

      // The last frame has started, so no further frame may start.
      if (phase == 0 && frame == frames)
        set_ctrl(ctrl_value[CtrlEncEn], 1'b0, ctrl_value[CtrlPartial]);
    end

    first = tb_dec_frame_cycle(0);
    last  = tb_dec_frame_cycle(1);
    tb_note($sformatf(
            "%s: frame %0d of %0d output from cycle %0d to %0d", label, frame, frames, first, last
            ));
    read_irq(status);
    expect_true($sformatf("%s: DEC_DONE is set after frame %0d of %0d", label, frame, frames),
                status[IrqDecDone]);
    clear_irq(32'h1 << IrqDecDone);
    expect_register(RegDecFrames, start + frame - dec_base);
  end

  waiting_for = "the test";
  wait_status_clear(StatusDecBusy, "DEC_BUSY to clear");

  // Reads of a slice's tail can still be open after the last beat, so the
  // memory stays as it is until every read has returned and no other
  // follows for a while.
  reads       = tb_axi_stat(StatAr);
  beats       = tb_axi_stat(StatReadBeats);
  quiet       = 0;
  deadline    = cycle + limit;
  waiting_for = $sformatf("%s: the reads of the last frame to end", label);
  while (quiet < ReadQuietClocks && cycle < deadline) begin
    @(posedge clk);
    quiet = tb_axi_stat(StatReadsOpen) == 0 && tb_axi_stat(StatAr) == reads ? quiet + 1 : 0;
    reads = tb_axi_stat(StatAr);
  end
  expect_true($sformatf("%s: the decoder's reads end within %0d cycles", label, limit),
              quiet >= ReadQuietClocks);
  beats = tb_axi_stat(StatReadBeats) - beats;
  tb_note($sformatf("%s: %0d read beats after DEC_BUSY cleared", label, beats));
  waiting_for = "the test";

  count = tb_panel_frames() - start;
  expect_true($sformatf("%s: decoder output %0d frames, expected %0d", label, count, frames),
              count == frames);
  count = tb_checks(CheckOutputFrames) - matched;
  expect_true($sformatf("%s: %0d of %0d frames match the model", label, count, frames),
              count == frames);
  read_irq(status);
  expect_true($sformatf("PARSE_OVERRUN is %0d, model %0d", status[IrqParseOverrun], flags & 1),
              status[IrqParseOverrun] == flags[0]);
  expect_true($sformatf("BP_UNSUPPORTED is %0d, model %0d", status[IrqBpUnsupported], flags >> 1 & 1
              ), status[IrqBpUnsupported] == flags[1]);
  if (RecMonitors)
    expect_true(
        $sformatf(
        "decoder reconstructed %0d frames, output %0d", tb_dec_rec_frames(), tb_panel_frames()),
        tb_dec_rec_frames() == tb_panel_frames());
endtask

// Memory holds the model's coding of image in the committed format cfg, read
// data comes latency clocks after its address in runs of about on clocks
// with pauses of about off clocks, and frames are decoded back to back.
task automatic paced_case(input string label, input tb_cfg_t cfg, input string image,
                          input int latency, input int on, input int off, input int line_blank,
                          input int frames, output bit stopped);
  int modes;
  int flags;
  int limit;
  tb_axi_timing(latency, 0, 0, 0, 0);
  tb_axi_read_pacing(on, off);
  configure(cfg);
  commit();
  modes = tb_mem_load(image, int'($urandom()), MaskAll);
  flags = tb_dec_expect(1);
  limit = paced_frame_limit(cfg, latency, on, off, line_blank);
  tb_note($sformatf(
          "%s: %0dx%0d, slices %0dx%0d, %0d bpp, QP_INIT %0d, base 0x%08h, %s (modes 0x%02h), read latency %0d, runs of %0d on and %0d off, %0d clocks a frame at most",
          label,
          cfg.frame_w,
          cfg.frame_h,
          cfg.slice_w,
          cfg.slice_h,
          cfg.bpp,
          cfg.qp_init,
          cfg.fm_base,
          image,
          modes,
          latency,
          on,
          off,
          limit
          ));
  decode_back_to_back(label, frames, limit, flags, stopped);
  tb_axi_read_pacing(0, 0);
endtask

// The two reported cases: 384x36 in slices of 224x12 with read data in runs
// of about 2 clocks every 25 and the panel always ready, and 312x10 in
// slices of 304x10 with runs of about 4 clocks every 33 and the panel ready
// in bursts. Images of few bits a block leave the decoder's output ahead of
// its fetch, which then still reads slice tails after the frame's last beat.
task automatic test_dec_back_to_back_paced();
  tb_cfg_t cfg;
  bit      stopped;
  cfg = cfg_make(384, 36, 224, 12, 1, 10, 32'h1000_0000);
  cfg.qp_init = 6;
  tb_panel_timing(0, 0, 0);
  paced_case("384x36 bars10", cfg, "ppm:bars10", 20, 2, 23, 0, 4, stopped);
  paced_case("384x36 glyphs10", cfg, "ppm:glyphs10", 20, 2, 23, 0, 4, stopped);

  cfg = cfg_make(312, 10, 304, 10, 1, 10, 32'h1000_0000);
  cfg.qp_init = 9;
  tb_panel_timing(24, 40, 40);
  paced_case("312x10 ramps10", cfg, "ppm:ramps10", 20, 4, 29, 24, 4, stopped);
  paced_case("312x10 gradients10", cfg, "ppm:gradients10", 20, 4, 29, 24, 4, stopped);
endtask

localparam int PacedRounds = 16;

// Random frames of one to three slice rows of two to four slices, at every
// rate, each decoded three times back to back from paced read data. Every
// second round takes an image of few bits a block, whose slice tails are
// still read after the frame's last beat.
task automatic test_dec_paced_random();
  string   images     [$];
  string   images10   [$];
  string   sparse     [$];
  string   sparse10   [$];
  string   list       [$];
  string   image;
  string   label;
  tb_cfg_t cfg;
  int      bpp;
  int      spr;
  int      latency;
  int      on;
  int      off;
  int      line_blank;
  int      pick;
  int      stopped;
  bit      stop;
  images = '{
      "ppm:testsrc",
      "ppm:drawtext",
      "ppm:lines",
      "ppm:glyphs",
      "ppm:twocolour",
      "noise",
      "mixed",
      "twoblocks",
      "ppm:cellauto",
      "ppm:life",
      "ppm:colorchart",
      "ppm:steps"
  };
  images10 = '{"ppm:ramps10", "ppm:glyphs10", "ppm:bars10", "ppm:zoneplate10", "noise", "extremes"};
  sparse = '{"ppm:twocolour", "ppm:glyphs", "twoblocks", "flatblocks"};
  sparse10 = '{"ppm:bars10", "ppm:glyphs10", "twoblocks", "flatblocks"};
  stopped = 0;
  for (int round = 0; round < PacedRounds; round++) begin
    case ($urandom_range(
        SCH_HAS_10BIT != 0 ? 2 : 1
    ))
      0: bpp = 6;
      1: bpp = 8;
      default: bpp = 10;
    endcase
    cfg = cfg_reset();
    cfg.depth10 = bpp == 10;
    cfg.bpp = bpp;
    spr = int'($urandom_range(2, 4));
    cfg.slice_w = 8 * int'($urandom_range(8, 40));
    cfg.frame_w = (spr - 1) * cfg.slice_w + 8 * int'($urandom_range(1, cfg.slice_w / 8));
    cfg.slice_h = min_slice_h(cfg.slice_w, bpp) + 2 * int'($urandom_range(3));
    cfg.frame_h = cfg.slice_h * int'($urandom_range(1, 3));
    cfg.qp_init = int'($urandom_range(qp_max(cfg)));
    cfg.fm_base = $urandom() & 32'hFFFF_FFF0;
    latency = int'($urandom_range(20, 40));
    on = int'($urandom_range(1, 6));
    off = int'($urandom_range(10, 40));
    line_blank = int'($urandom_range(8));
    tb_panel_timing(line_blank, int'($urandom_range(40)), $urandom_range(1) != 0 ? 0 : 25);
    if (round % 2 == 0 && cfg.depth10) list = images10;
    else if (round % 2 == 0) list = images;
    else if (cfg.depth10) list = sparse10;
    else list = sparse;
    pick  = int'($urandom_range(list.size() - 1));
    image = list[pick];
    label = $sformatf("round %0d", round + 1);
    paced_case(label, cfg, image, latency, on, off, line_blank, 3, stop);
    stopped += stop;
  end
  tb_note($sformatf("the decoder stopped in %0d of %0d rounds", stopped, PacedRounds));
endtask

// =============================================================================
// Builds without 10-bit samples
// =============================================================================

task automatic test_no10();
  tb_cfg_t        cfg;
  logic    [31:0] status;
  int             writes;
  cfg = cfg_make(256, 64, 96, 4, 1, 10, 32'h0000_0000);
  configure(cfg);
  expect_register(RegStatus, 32'h0, 32'h1 << StatusCfgOk);
  clear_irq();
  tb_axi_forget_writes();
  writes = tb_axi_stat(StatAw);
  void'(tb_src_frame("ppm:ramps10", 2, FaultNone, 0, 0, 1));
  enable_encoder();
  wait_irq(32'h1 << IrqCfgRefused, "CFG_REFUSED of a 10-bit frame", 100_000, status);
  waiting_for = "the refused frame to be dropped";
  while (tb_src_pending() != 0) @(posedge clk);
  wait_cycles(200);
  expect_true("the 10-bit frame wrote nothing", tb_axi_stat(StatAw) == writes);
  encode_decode(cfg_make(256, 64, 128, 16, 0, 8, 32'h0001_0000), "ppm:testsrc");
  encode_decode(cfg_make(256, 64, 128, 8, 0, 6, 32'h0002_0000), "ppm:glyphs");
endtask

// =============================================================================
// Random configurations
// =============================================================================

task automatic test_random();
  string   images  [$];
  string   images10[$];
  tb_cfg_t cfg;
  int      bpp;
  int      spr;
  images = '{
      "ppm:testsrc",
      "ppm:drawtext",
      "ppm:lines",
      "ppm:glyphs",
      "ppm:twocolour",
      "noise",
      "mixed",
      "twoblocks",
      "ppm:cellauto",
      "ppm:life",
      "ppm:colorchart",
      "ppm:steps"
  };
  images10 = '{"ppm:ramps10", "ppm:glyphs10", "ppm:bars10", "ppm:zoneplate10", "noise", "extremes"};
  for (int round = 0; round < 6; round++) begin
    case ($urandom_range(
        SCH_HAS_10BIT != 0 ? 2 : 1
    ))
      0: bpp = 6;
      1: bpp = 8;
      default: bpp = 10;
    endcase
    cfg = cfg_reset();
    cfg.depth10 = bpp == 10;
    cfg.bpp = bpp;
    cfg.slice_w = 8 * int'($urandom_range(8, $urandom_range(1) != 0 ? 24 : 60));
    spr = int'($urandom_range(1, 1920 / cfg.slice_w < 30 ? 1920 / cfg.slice_w : 30));
    cfg.frame_w = (spr - 1) * cfg.slice_w + 8 * int'($urandom_range(1, cfg.slice_w / 8));
    if (spr == 1) cfg.frame_w = cfg.slice_w;
    cfg.slice_h = min_slice_h(cfg.slice_w, bpp) + 2 * int'($urandom_range(2));
    cfg.frame_h = cfg.slice_h *
        int'($urandom_range(1, 24 * 64 * 4 / (cfg.frame_w * cfg.slice_h) + 1));
    cfg.qp_init = int'($urandom_range(qp_max(cfg)));
    cfg.fm_base = $urandom() & 32'hFFFF_FFF0;
    tb_src_gaps($urandom_range(1) != 0 ? 0 : 25);
    tb_panel_timing(int'($urandom_range(8)), int'($urandom_range(40)), $urandom_range(1
                    ) != 0 ? 0 : 25);
    tb_axi_timing(int'($urandom_range(4, 60)), int'($urandom_range(20)), int'($urandom_range(20)),
                  int'($urandom_range(20)), int'($urandom_range(20)));
    tb_note($sformatf(
            "frame %0dx%0d, slices %0dx%0d, %0d bpp, QP_INIT %0d, base 0x%08h",
            cfg.frame_w,
            cfg.frame_h,
            cfg.slice_w,
            cfg.slice_h,
            bpp,
            cfg.qp_init,
            cfg.fm_base
            ));
    encode_decode(cfg, cfg.depth10 ? images10[$urandom_range(images10.size()-1
                  )] : images[$urandom_range(images.size()-1)]);
  end
endtask

// =============================================================================
// Synthesized netlist
// =============================================================================

// Four slices of a 10-bit image that the model codes with every mode. The
// slices in memory must equal the model's, so the netlist has coded every
// mode as well, and the decoder reads them back.
task automatic test_gls_frame();
  tb_cfg_t cfg;
  int      id;
  int      modes;
  cycle_limit = 20_000;
  cfg = cfg_make(128, 12, 64, 6, 1, 10, 32'h0001_0000);
  cfg.qp_init = 0;
  configure(cfg);
  encode("ppm:gradients10", FaultNone, 0, 0, id);
  modes = tb_enc_modes(id);
  expect_true($sformatf("frame %0d codes modes 0x%02h, expected 0x%02h", id, modes, MaskAll),
              modes == MaskAll);
  decode(1);
endtask

// =============================================================================
// Corner cases of the storage cuts
// =============================================================================

import "DPI-C" function int tb_substream_share(
  input string spec,
  input int    seed,
  input int    column,
  input int    substream
);
import "DPI-C" function int tb_slot_end_count(
  input string spec,
  input int    seed,
  input int    least
);

// Every block row of the 1912-pixel slices holds full-range Co noise beside
// flat Y and Cg in blocks 0 to 36 and 200 to 238, and flat blocks between
// them and in the 8-pixel slice. The model must give Co two thirds of the
// budget of every wide slice or more, with the header, Y and Cg light.
task automatic throughput_co_noise();
  tb_cfg_t cfg;
  int      share;
  cfg = cfg_make(1920, 1080, 1912, 2, 1, 10, 32'h0000_0000);
  configure(cfg);
  share = tb_substream_share("ppm:conoise10", 21, 0, 2);
  expect_true($sformatf("Co takes %0d/1000 of the budget of every wide slice", share),
              share >= 667);
  throughput(cfg, "ppm:conoise10");
endtask

// Frames of one 64-pixel slice column at full rate, where the items of the
// line pair above come from the block fed back just before them
task automatic throughput_narrow();
  throughput(cfg_make(64, 1080, 64, 6, 0, 8, 32'h0000_0000), "ppm:testsrc");
  throughput(cfg_make(64, 1080, 64, 4, 1, 10, 32'h0001_0000), "ppm:zoneplate10");
endtask

// Slices of 72x6 at 6 bpp have regions of 21 beats, so the last line of
// every slice in the read buffer holds one beat. Rows of two and three
// slices, one with an 8-pixel last slice, are encoded and decoded, and then
// decoded again with 64 random picks of slices filled with random bytes. An
// overrun means that the parse read up to the last slot.
task automatic test_odd_line_end();
  tb_cfg_t list     [$];
  string   images   [2];
  int      flags;
  int      overruns;
  images = '{"ppm:budgetnoise8", "mixed"};
  list.push_back(cfg_make(144, 48, 72, 6, 0, 6, 32'h0000_0000));
  list.push_back(cfg_make(216, 48, 72, 6, 0, 6, 32'h0001_0000));
  list.push_back(cfg_make(152, 48, 72, 6, 0, 6, 32'h0002_0000));
  overruns = 0;
  foreach (list[index]) begin
    list[index].qp_init = 8;
    tb_note($sformatf("frame %0dx%0d, slices 72x6, 6 bpp", list[index].frame_w, list[index].frame_h
            ));
    foreach (images[image]) encode_decode(list[index], images[image]);
    void'(tb_mem_corrupt(3, 64, int'($urandom()), 0));
    flags = tb_dec_expect(1);
    overruns += flags & 1;
    decode_expected(1, flags);
  end
  expect_true($sformatf("random slices overran the budget (%0d frames)", overruns), overruns > 0);
endtask

// Slices of 64x6 at 8 bpp have regions of 24 beats, and one whose next slot
// at slice end is 62 or more leaves no beat for a zero fill. The memory check
// holds every byte of each region to the model, and the frame is decoded.
task automatic test_no_fill();
  tb_cfg_t cfg;
  int      reached;
  cfg = cfg_make(1920, 96, 64, 6, 0, 8, 32'h0000_0000);
  cfg.qp_init = 8;
  configure(cfg);
  reached = tb_slot_end_count("ppm:budgetnoise8", 21, 62);
  expect_true($sformatf("%0d slices end at slot 62 or later", reached), reached > 0);
  encode_decode(cfg, "ppm:budgetnoise8");
endtask

// =============================================================================
// Test selection
// =============================================================================

task automatic run_test();
  tb_panel_timing(4, 16, 0);
  tb_axi_timing(40, 0, 0, 0, 0);
  cycle_limit = 3_000_000;
  case (test_name)
    "regs": test_regs();
    "cfg_check": test_cfg_check();
    "rate6": test_rate(6);
    "rate8": test_rate(8);
    "rate10": test_rate(10);
    "slices": test_slices();
    "last_slice": test_last_slice();
    "wide_slice": test_wide_slice();
    "min_slice": test_min_slice();
    "flat_two":
    test_content('{"flat", "flatblocks", "twoblocks", "ppm:twocolour", "ppm:flat"}, 1'b0);
    "noise": test_content('{"noise"}, 1'b1);
    "extremes": test_content('{"extremes", "ppm:bars10"}, 1'b0);
    "last_edge": test_last_edge();
    "framing": test_framing();
    "enable": test_enable();
    "framing_random": test_framing_random();
    "axi_errors": test_axi_errors();
    "gaps": test_gaps();
    "reset": test_reset();
    "dec_reset": test_dec_reset(1'b0);
    "dec_reset_left": test_dec_reset(1'b1);
    "partial": test_partial();
    "partial_random": test_partial_random();
    "reset_random": test_reset_random();
    "reset_pulse": test_reset_pulse();
    "reset_zero_fill": test_reset_zero_fill();
    "format_change": test_format_change();
    "concurrent": test_concurrent();
    "dec_wait": test_dec_wait();
    "format_dec_en_late": test_format_dec_en_late();
    "format_dec_en_clear": test_format_dec_en_clear(1'b0);
    "format_dec_en_early": test_format_dec_en_clear(1'b1);
    "format_hold_status": test_format_hold_status();
    "throughput_480":
    throughput(cfg_make(1920, 1080, 480, 108, 0, 8, 32'h0000_0000), "ppm:testsrc");
    "throughput_64":
    throughput(cfg_make(1920, 1080, 64, 4, 1, 10, 32'h0000_0000), "ppm:gradients10");
    "throughput_flat": throughput(cfg_make(1920, 1080, 480, 108, 0, 8, 32'h0000_0000), "flat");
    "throughput_1912":
    throughput(cfg_make(1920, 1080, 1912, 2, 1, 10, 32'h0000_0000), "ppm:gradients10");
    "throughput_72": throughput(cfg_make(72, 1080, 64, 4, 1, 10, 32'h0000_0000), "ppm:gradients10");
    "throughput_1912_flat": throughput(cfg_make(1920, 1080, 1912, 2, 1, 10, 32'h0000_0000), "flat");
    "throughput_1912_cap": throughput_cap(cfg_make(1920, 1080, 1912, 2, 1, 10, 32'h0000_0000));
    "throughput_64_cap": throughput_cap(cfg_make(1920, 1080, 64, 4, 1, 10, 32'h0000_0000));
    "throughput_1912_co": throughput_co_noise();
    "throughput_narrow": throughput_narrow();
    "odd_line_end": test_odd_line_end();
    "no_fill": test_no_fill();
    "decode_full": test_decode_full();
    "dec_rate_72": decode_rate(cfg_make(72, 240, 64, 4, 1, 10, 32'h1000_0000));
    "dec_rate_72_1080": decode_rate(cfg_make(72, 1080, 64, 4, 1, 10, 32'h1000_0000));
    "dec_rate_1912": decode_rate(cfg_make(1920, 240, 1912, 2, 1, 10, 32'h1000_0000));
    "dec_rate_200": decode_rate(cfg_make(200, 600, 64, 6, 1, 10, 32'h1000_0000), 6, 250, 280, 110);
    "dec_rate_248": decode_rate(cfg_make(248, 480, 120, 4, 1, 10, 32'h1000_0000), 6, 350, 70, 14);
    "dec_rate_sweep": test_dec_rate_sweep(400_000);
    "dec_rate_spr30": test_dec_rate_spr30();
    "dec_rate_spr2": test_dec_rate_spr2();
    "dec_rate_spr45": test_dec_rate_spr45();
    "dec_rate_spr17": test_dec_rate_spr17();
    "dec_rate_dense_start": test_dec_rate_dense_start();
    "dec_back_to_back_paced": test_dec_back_to_back_paced();
    "dec_paced_random": test_dec_paced_random();
    "dec_rate_dense_rows": test_dec_rate_dense_rows();
    "dec_rate_dense_narrow": test_dec_rate_dense_narrow();
    "dec_rate_dense_sweep": test_dec_rate_dense_sweep();
    "dec_rate_cap_rows": test_dec_rate_cap_rows();
    "bp_unsupported": test_bp_unsupported();
    "corrupt": test_corrupt(1'b0);
    "corrupt_any": test_corrupt(1'b1);
    "corrupt_wide": test_corrupt_wide();
    "no10": test_no10();
    "random": test_random();
    "gls_frame": test_gls_frame();
    default: tb_fail($sformatf("unknown test %s", test_name));
  endcase
  waiting_for = "the last checks";
  wait_cycles(50);
  if (RecMonitors) expect_true("no encoded frame is left incomplete", tb_enc_pending() == 0);
  expect_true("no decoded frame is left incomplete", tb_panel_busy() == 0);
  if (RecMonitors)
    expect_true("no decoder reconstruction is left incomplete", tb_dec_rec_open() == 0);
endtask
