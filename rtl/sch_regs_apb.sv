// =============================================================================
// sch_regs_apb.sv : APB4 register file and read mux
// =============================================================================

module sch_regs_apb
  import sch_pkg::*;
  import sch_regs_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1,
    parameter bit SCH_HAS_BP    = 1'b1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
           sch_apb_if.slave                                   apb,
    // register fields
    output logic                                              enc_en,
    output logic                                              dec_en,
    output logic            [          DimW-1:0]              frame_w,
    output logic            [          DimW-1:0]              frame_h,
    output logic            [          DimW-1:0]              slice_w,
    output logic            [          DimW-1:0]              slice_h,
    output logic                                              depth10,
    output logic            [               3:0]              bpp,
    output logic            [           QpW-1:0]              qp_init,
    output logic            [              31:0]              fm_base,
    output sch_win_t                                          win,
    output sch_qpt_t        [QpTableEntries-1:0]              qpt,
    output logic            [ LambdaEntries-1:0][LambdaW-1:0] lambda,
    output logic            [     IrqEvents-1:0]              irq_enable,
    // side effects of writes
    output logic                                              recompute,
    output logic                                              commit_request,
    output logic            [     IrqEvents-1:0]              irq_clear,
    output logic            [               3:0]              errors_clear,
    // values owned by the control block
    input  logic            [               3:0]              status,
    input  logic            [     IrqEvents-1:0]              irq_status,
    input  logic            [              31:0]              enc_frames,
    input  logic            [              31:0]              dec_frames,
    input  logic            [              31:0]              axi_errors
);

  // ===========================================================================
  // Access decode
  // ===========================================================================

  logic                access;
  logic                write;
  logic                read;
  logic [RegWordW-1:0] word;
  logic [        31:0] byte_mask;
  logic                in_qp_table;
  logic                in_lambda;
  logic                mapped;
  logic [         3:0] qp_entry;
  logic [         4:0] lambda_entry;

  // The port completes every access in its first access-phase clock, and
  // pready follows reset so that no transfer completes while in reset.
  assign apb.pready = rst_n;

  assign access = apb.psel && apb.penable && rst_n;
  assign write = access && apb.pwrite;
  assign read = access && !apb.pwrite;
  assign word = apb.paddr[11:2];
  assign byte_mask = {{8{apb.pstrb[3]}}, {8{apb.pstrb[2]}}, {8{apb.pstrb[1]}}, {8{apb.pstrb[0]}}};

  assign in_qp_table = word[RegWordW-1:4] == WordQpTable[RegWordW-1:4];
  assign in_lambda = word >= WordLambda && word < WordLambda + RegWordW'(LambdaEntries);
  assign qp_entry = word[3:0];
  assign lambda_entry = 5'(word - WordLambda);
  assign mapped = word <= WordAxiErrors || in_qp_table || in_lambda;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] enable);
    return (old & ~enable) | (data & enable);
  endfunction

  // ===========================================================================
  // Stored registers
  // ===========================================================================

  logic [31:0] ctrl_q;
  logic [31:0] frame_size_q;
  logic [31:0] slice_size_q;
  logic [31:0] format_q;
  logic [31:0] fm_base_q;
  logic [31:0] win_col_q;
  logic [31:0] win_row_q;
  logic [31:0] irq_enable_q;
  logic [31:0] qp_table_q   [QpTableEntries];
  logic [31:0] lambda_q     [ LambdaEntries];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q       <= '0;
      frame_size_q <= ResetFrameSize;
      slice_size_q <= ResetSliceSize;
      format_q     <= ResetFormat;
      fm_base_q    <= '0;
      win_col_q    <= '0;
      win_row_q    <= '0;
      irq_enable_q <= '0;
      for (int entry = 0; entry < QpTableEntries; entry++) begin
        qp_table_q[entry] <= reset_qp_table(entry);
      end
      for (int entry = 0; entry < LambdaEntries; entry++) begin
        lambda_q[entry] <= reset_lambda(entry);
      end
    end else if (write) begin
      case (word)
        WordCtrl:      ctrl_q <= merge(ctrl_q, apb.pwdata, byte_mask & MaskCtrl);
        WordFrameSize: frame_size_q <= merge(frame_size_q, apb.pwdata, byte_mask & MaskSize);
        WordSliceSize: slice_size_q <= merge(slice_size_q, apb.pwdata, byte_mask & MaskSize);
        WordFormat:    format_q <= merge(format_q, apb.pwdata, byte_mask & MaskFormat);
        WordFmBase:    fm_base_q <= merge(fm_base_q, apb.pwdata, byte_mask & MaskFmBase);
        WordWinCol:    win_col_q <= merge(win_col_q, apb.pwdata, byte_mask & MaskWinCol);
        WordWinRow:    win_row_q <= merge(win_row_q, apb.pwdata, byte_mask & MaskWinRow);
        WordIrqEnable: irq_enable_q <= merge(irq_enable_q, apb.pwdata, byte_mask & MaskIrq);
        default: begin
          for (int entry = 0; entry < QpTableEntries; entry++) begin
            if (in_qp_table && qp_entry == 4'(entry)) begin
              qp_table_q[entry] <= merge(qp_table_q[entry], apb.pwdata, byte_mask & MaskQpTable);
            end
          end
          for (int entry = 0; entry < LambdaEntries; entry++) begin
            if (in_lambda && lambda_entry == 5'(entry)) begin
              lambda_q[entry] <= merge(lambda_q[entry], apb.pwdata, byte_mask & MaskLambda);
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Write side effects
  // ===========================================================================

  logic [31:0] control_written;

  assign control_written = merge(ctrl_q, apb.pwdata, byte_mask & MaskCtrl);

  // Fields that feed the derived values and the legality check restart their
  // computation. A CTRL write restarts it only when PARTIAL changes, so that
  // a COMMIT can act at once.
  always_comb begin
    recompute = 1'b0;
    if (write) begin
      case (word)
        WordFrameSize, WordSliceSize, WordFormat, WordWinCol, WordWinRow: recompute = 1'b1;
        WordCtrl: recompute = control_written[CtrlPartial] != ctrl_q[CtrlPartial];
        default: recompute = 1'b0;
      endcase
    end
  end

  assign commit_request = write && word == WordCtrl && apb.pstrb[0] && apb.pwdata[CtrlCommit];
  assign irq_clear = write && word == WordIrqStatus ? apb.pwdata[IrqEvents-1:0]
                                                      & byte_mask[IrqEvents-1:0] : '0;
  assign errors_clear = write && word == WordAxiErrors ? apb.pstrb : '0;

  // ===========================================================================
  // Fields
  // ===========================================================================

  assign enc_en = ctrl_q[CtrlEncEn];
  assign dec_en = ctrl_q[CtrlDecEn];
  assign frame_w = frame_size_q[DimW-1:0];
  assign frame_h = frame_size_q[16+:DimW];
  assign slice_w = slice_size_q[DimW-1:0];
  assign slice_h = slice_size_q[16+:DimW];
  assign depth10 = format_q[0];
  assign bpp = format_q[7:4];
  assign qp_init = format_q[8+:QpW];
  assign fm_base = fm_base_q;
  assign irq_enable = irq_enable_q[IrqEvents-1:0];

  assign win.partial = ctrl_q[CtrlPartial];
  assign win.win_col0 = win_col_q[SliceColW-1:0];
  assign win.win_col1 = win_col_q[16+:SliceColW];
  assign win.win_row0 = win_row_q[SliceRowW-1:0];
  assign win.win_row1 = win_row_q[16+:SliceRowW];

  always_comb begin
    for (int entry = 0; entry < QpTableEntries; entry++) begin
      qpt[entry].th = qp_table_q[entry][ThW-1:0];
      qpt[entry].qp = qp_table_q[entry][16+:QpW];
    end
    for (int entry = 0; entry < LambdaEntries; entry++) begin
      lambda[entry] = lambda_q[entry][LambdaW-1:0];
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [31:0] build_value;
  logic [31:0] read_value;

  assign build_value = {BuildVersion, 8'(MaxSlicesPerRow), 6'b0, SCH_HAS_BP, SCH_HAS_10BIT};

  always_comb begin
    case (word)
      WordId:        read_value = IdValue;
      WordBuild:     read_value = build_value;
      WordCtrl:      read_value = ctrl_q;
      WordStatus:    read_value = 32'(status);
      WordFrameSize: read_value = frame_size_q;
      WordSliceSize: read_value = slice_size_q;
      WordFormat:    read_value = format_q;
      WordFmBase:    read_value = fm_base_q;
      WordWinCol:    read_value = win_col_q;
      WordWinRow:    read_value = win_row_q;
      WordIrqStatus: read_value = 32'(irq_status);
      WordIrqEnable: read_value = irq_enable_q;
      WordEncFrames: read_value = enc_frames;
      WordDecFrames: read_value = dec_frames;
      WordAxiErrors: read_value = axi_errors;
      default: begin
        read_value = '0;
        for (int entry = 0; entry < QpTableEntries; entry++) begin
          if (in_qp_table && qp_entry == 4'(entry)) begin
            read_value = qp_table_q[entry];
          end
        end
        for (int entry = 0; entry < LambdaEntries; entry++) begin
          if (in_lambda && lambda_entry == 5'(entry)) begin
            read_value = lambda_q[entry];
          end
        end
      end
    endcase
  end

  assign apb.prdata  = read && mapped ? read_value : '0;
  assign apb.pslverr = access && !mapped;

endmodule
