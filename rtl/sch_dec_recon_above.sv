// =============================================================================
// sch_dec_recon_above.sv : line pair above, read queue and window
// =============================================================================

module sch_dec_recon_above
  import sch_pkg::*;
  import sch_dec_recon_pkg::*;
#(
    parameter int QueueCols = 3
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        frame_start,
    input  logic        [BlockColW-1:0] frame_cols,
    input  logic        [BlockRowW-1:0] frame_rows,
    input  logic                        in_valid,
    input  logic        [BlockColW-1:0] in_col,
    input  logic        [BlockColW-1:0] in_cols,
    output logic                        aligned,
    input  logic                        leave,
    input  logic                        leave_row_end,
    input  logic                        leave_frame_last,
    output sch_window_t                 window,
    input  logic                        out_load,
    input  logic        [BlockColW-1:0] out_col,
    input  logic                        out_first,
    input  sch_blk_t                    out_pix
);

  localparam int SlotW = $clog2(QueueCols);
  localparam int CountW = $clog2(QueueCols + 1);

  // ===========================================================================
  // RAM port
  // ===========================================================================

  logic                  wr_busy;
  logic                  wr_line;
  logic [ BlockColW-1:0] wr_col;
  logic                  rd_issue;
  logic                  rd_line;
  logic [ BlockColW-1:0] rd_col;
  logic                  ram_en;
  logic [AboveAddrW-1:0] ram_addr;
  logic [     LineW-1:0] ram_wdata;
  logic [     LineW-1:0] ram_rdata;

  assign ram_en    = wr_busy || rd_issue;
  assign ram_addr  = wr_busy ? {wr_col, wr_line} : {rd_col, rd_line};
  assign ram_wdata = wr_line ? LineW'(out_pix[2*BlockW-1:BlockW]) : LineW'(out_pix[BlockW-1:0]);

  sch_ram_sp #(
      .WIDTH(LineW),
      .DEPTH(AboveWords)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (wr_busy),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Writes of reconstructed blocks
  // ===========================================================================

  logic                 wr_toggle;
  logic [BlockNumW-1:0] wr_count;
  logic                 wr_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_busy   <= 1'b0;
      wr_line   <= 1'b0;
      wr_toggle <= 1'b0;
      wr_count  <= '0;
    end else if (out_load) begin
      wr_busy <= 1'b1;
      wr_line <= 1'b0;
    end else if (wr_busy) begin
      wr_line <= 1'b1;
      if (wr_line) begin
        wr_busy <= 1'b0;
        if (wr_first) begin
          wr_toggle <= !wr_toggle;
          wr_count  <= BlockNumW'(1);
        end else begin
          wr_count <= wr_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      wr_col   <= out_col;
      wr_first <= out_first;
    end
  end

  // ===========================================================================
  // Reads running ahead
  // ===========================================================================

  // Row r - 1 is read column by column for every block row r >= 1 of the
  // frame. A column is read only once its block is written in this frame.
  logic                 rd_active;
  logic                 rd_toggle;
  logic [BlockColW-1:0] rd_cols;
  logic [BlockRowW-1:0] rd_row;
  logic [BlockRowW-1:0] rd_last_row;
  logic [BlockNumW-1:0] rd_index;
  logic                 rd_written;
  logic [   CountW-1:0] q_alloc;
  logic [   CountW-1:0] q_count;
  logic [    SlotW-1:0] q_wp;
  logic [    SlotW-1:0] q_rp;
  logic                 pop;

  assign rd_written = rd_toggle == wr_toggle && rd_index < wr_count;
  assign rd_issue = !wr_busy && rd_active
      && (rd_line || (q_alloc < CountW'(QueueCols) && rd_written));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active <= 1'b0;
      rd_toggle <= 1'b0;
      rd_line   <= 1'b0;
    end else if (frame_start) begin
      rd_active <= frame_rows > BlockRowW'(1);
      rd_toggle <= !rd_toggle;
      rd_line   <= 1'b0;
    end else if (rd_issue) begin
      rd_line <= !rd_line;
      if (rd_line && rd_col == rd_cols - 1'b1 && rd_row == rd_last_row) begin
        rd_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) begin
      rd_cols     <= frame_cols;
      rd_last_row <= frame_rows - BlockRowW'(2);
      rd_col      <= '0;
      rd_row      <= '0;
      rd_index    <= '0;
    end else if (rd_issue && rd_line) begin
      rd_index <= rd_index + 1'b1;
      if (rd_col == rd_cols - 1'b1) begin
        rd_col <= '0;
        rd_row <= rd_row + 1'b1;
      end else begin
        rd_col <= rd_col + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Column queue
  // ===========================================================================

  sch_column_t             queue      [QueueCols];
  logic                    land_valid;
  logic                    land_line;
  logic        [SlotW-1:0] land_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_valid <= 1'b0;
      q_alloc    <= '0;
      q_count    <= '0;
      q_wp       <= '0;
      q_rp       <= '0;
    end else begin
      land_valid <= rd_issue;
      q_alloc    <= q_alloc + CountW'(rd_issue && !rd_line) - CountW'(pop);
      q_count    <= q_count + CountW'(land_valid && land_line) - CountW'(pop);
      if (rd_issue && rd_line) q_wp <= SlotW'((int'(q_wp) + 1) % QueueCols);
      if (pop) q_rp <= SlotW'((int'(q_rp) + 1) % QueueCols);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      land_line <= rd_line;
      land_slot <= q_wp;
    end
    for (int slot = 0; slot < QueueCols; slot++) begin
      if (land_valid && land_slot == SlotW'(slot)) begin
        queue[slot][land_line] <= sch_line_t'(ram_rdata);
      end
    end
  end

  sch_column_t head;

  always_comb begin
    head = queue[0];
    for (int slot = 1; slot < QueueCols; slot++) begin
      if (q_rp == SlotW'(slot)) head = queue[slot];
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  // The window holds block columns c - 2 to c + 2 of the row above once the
  // block in column c is aligned. Each block row shifts in its columns from
  // the queue, or placeholders in the frame's top row and past the frame
  // edge, and then two placeholders.
  sch_column_t                 columns      [WinCols];
  logic        [  WinIdxW-1:0] win_idx;
  logic        [  WinIdxW-1:0] win_target;
  logic        [BlockColW-1:0] win_cols;
  logic                        win_real;
  logic                        element_real;
  logic        [  WinIdxW-1:0] goal;
  logic                        shift;

  // An empty input stage lets the window run on to the next block's place.
  assign goal = in_valid ? WinIdxW'(in_col) + WinIdxW'(3) : win_target;
  assign element_real = win_real && win_idx < WinIdxW'(in_valid ? in_cols : win_cols);
  assign shift = !leave && win_idx < goal && (!element_real || q_count != '0);
  assign pop = shift && element_real;
  assign aligned = in_valid && win_idx == WinIdxW'(in_col) + WinIdxW'(3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_idx    <= '0;
      win_target <= WinIdxW'(3);
      win_real   <= 1'b0;
    end else if (leave) begin
      if (leave_row_end) begin
        win_idx    <= '0;
        win_target <= WinIdxW'(3);
        win_real   <= !leave_frame_last;
      end else begin
        win_target <= WinIdxW'(in_col) + WinIdxW'(4);
      end
    end else if (shift) begin
      win_idx <= win_idx + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) win_cols <= in_cols;
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      for (int col = 0; col < WinCols - 1; col++) begin
        columns[col] <= columns[col+1];
      end
      columns[WinCols-1] <= head;
    end
  end

  always_comb begin
    for (int col = 0; col < WinCols; col++) begin
      for (int line = 0; line < 2; line++) begin
        for (int x = 0; x < BlockW; x++) begin
          window[line][BlockW*col+x] = columns[col][line][x];
        end
      end
    end
  end

endmodule
