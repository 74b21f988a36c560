// =============================================================================
// sch_fm_agent_formal.sv : memory agent interlock and AXI proof harness
// =============================================================================

module sch_fm_agent_formal
  import sch_pkg::*;
#(
    parameter int GROUP = 0
) (
    input logic                        clk,
    input logic                        rst_n,
    // write commands and data
    input logic                        wr_cmd_valid,
    input sch_wr_cmd_e                 wr_cmd_type,
    input logic        [SliceIdxW-1:0] wr_cmd_slice,
    input logic        [SliceRowW-1:0] wr_cmd_row,
    input logic        [ BeatOffW-1:0] wr_cmd_beat,
    input logic        [BurstLenW-1:0] wr_cmd_len,
    input logic                        wr_w_valid,
    input logic        [ MemDataW-1:0] wr_w_data,
    input logic        [ MemStrbW-1:0] wr_w_strb,
    input logic                        wr_w_last,
    // read commands and data
    input logic                        rd_cmd_valid,
    input sch_rd_cmd_e                 rd_cmd_type,
    input logic        [SliceIdxW-1:0] rd_cmd_slice,
    input logic        [SliceRowW-1:0] rd_cmd_row,
    input logic        [ BeatOffW-1:0] rd_cmd_beat,
    input logic        [BurstLenW-1:0] rd_cmd_len,
    input logic        [   RdTagW-1:0] rd_cmd_tag,
    input logic                        rd_r_ready,
    // memory
    input logic                        awready,
    input logic                        wready,
    input logic                        bvalid,
    input logic        [          1:0] bresp,
    input logic                        arready,
    input logic                        rvalid,
    input logic        [ MemDataW-1:0] rdata,
    input logic        [          1:0] rresp,
    input logic                        rlast,
    // configuration
    input sch_fmt_t                    enc_fmt,
    input sch_fmt_t                    dec_fmt,
    // tracked entries
    input logic                        pick_aw,
    input logic                        pick_rd
);

  localparam int OUTSTANDING = 8;
  localparam int OPEN_ROWS = 4;
  localparam int TRACK_DEPTH = 31;
  localparam int LevelWidth = $clog2(TRACK_DEPTH + 1);

  // ===========================================================================
  // Agent
  // ===========================================================================

  sch_wr_if wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_rd_if rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sch_cfg_if enc_cfg ();
  sch_cfg_if dec_cfg ();
  sch_ctl_if ctl ();

  assign wr.cmd_valid   = wr_cmd_valid;
  assign wr.cmd_type    = wr_cmd_type;
  assign wr.cmd_slice   = wr_cmd_slice;
  assign wr.cmd_row     = wr_cmd_row;
  assign wr.cmd_beat    = wr_cmd_beat;
  assign wr.cmd_len     = wr_cmd_len;
  assign wr.w_valid     = wr_w_valid;
  assign wr.w_data      = wr_w_data;
  assign wr.w_strb      = wr_w_strb;
  assign wr.w_last      = wr_w_last;

  assign rd.cmd_valid   = rd_cmd_valid;
  assign rd.cmd_type    = rd_cmd_type;
  assign rd.cmd_slice   = rd_cmd_slice;
  assign rd.cmd_row     = rd_cmd_row;
  assign rd.cmd_beat    = rd_cmd_beat;
  assign rd.cmd_len     = rd_cmd_len;
  assign rd.cmd_tag     = rd_cmd_tag;
  assign rd.r_ready     = rd_r_ready;

  assign axi.awready    = awready;
  assign axi.wready     = wready;
  assign axi.bid        = '0;
  assign axi.bresp      = bresp;
  assign axi.bvalid     = bvalid;
  assign axi.arready    = arready;
  assign axi.rid        = 4'd1;
  assign axi.rdata      = rdata;
  assign axi.rresp      = rresp;
  assign axi.rlast      = rlast;
  assign axi.rvalid     = rvalid;

  assign enc_cfg.fmt    = enc_fmt;
  assign enc_cfg.win    = '0;
  assign enc_cfg.qpt    = '0;
  assign enc_cfg.lambda = '0;
  assign dec_cfg.fmt    = dec_fmt;
  assign dec_cfg.win    = '0;
  assign dec_cfg.qpt    = '0;
  assign dec_cfg.lambda = '0;

  sch_fm_agent u_agent (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr     (wr),
      .rd     (rd),
      .axi    (axi),
      .enc_cfg(enc_cfg),
      .dec_cfg(dec_cfg),
      .ctl    (ctl)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started = 1'b0;
  logic live;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign live = started && rst_n;

  // ===========================================================================
  // Shadow counts
  // ===========================================================================

  logic       aw_fire;
  logic       w_fire;
  logic       b_fire;
  logic       ar_fire;
  logic       r_fire;
  logic [7:0] writes_open;
  logic [7:0] writes_answerable;
  logic [7:0] reads_open;
  logic [7:0] beat_index;

  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire  = axi.wvalid && axi.wready;
  assign b_fire  = axi.bvalid && axi.bready;
  assign ar_fire = axi.arvalid && axi.arready;
  assign r_fire  = axi.rvalid && axi.rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open       <= '0;
      writes_answerable <= '0;
      reads_open        <= '0;
      beat_index        <= '0;
    end else begin
      writes_open <= writes_open + 8'(aw_fire) - 8'(b_fire);
      writes_answerable <= writes_answerable + 8'(w_fire && axi.wlast) - 8'(b_fire);
      reads_open <= reads_open + 8'(ar_fire) - 8'(r_fire && axi.rlast);
      if (w_fire) begin
        beat_index <= axi.wlast ? '0 : beat_index + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Memory answers only what was asked
  // ===========================================================================

  always_comb begin
    if (live) begin
      assume (!bvalid || writes_answerable != '0);
      assume (!rvalid || reads_open != '0);
    end
  end

  // ===========================================================================
  // Tracked write burst and read command
  // ===========================================================================

  logic                  aw_tracking;
  logic [LevelWidth-1:0] aw_ahead;
  logic [           7:0] aw_len;
  logic [LevelWidth-1:0] aw_level;
  logic                  rd_tracking;
  logic [LevelWidth-1:0] rd_ahead;
  logic [    RdTagW-1:0] rd_tag;
  logic [LevelWidth-1:0] rd_level;

  sch_fifo_track #(
      .WIDTH(8),
      .DEPTH(TRACK_DEPTH)
  ) u_aw_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (aw_fire),
      .pop     (w_fire && axi.wlast),
      .in_data (axi.awlen),
      .pick    (pick_aw),
      .tracking(aw_tracking),
      .ahead   (aw_ahead),
      .data    (aw_len),
      .level   (aw_level)
  );

  sch_fifo_track #(
      .WIDTH(RdTagW),
      .DEPTH(TRACK_DEPTH)
  ) u_rd_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (rd.cmd_valid && rd.cmd_ready && rd.cmd_type == RdData),
      .pop     (rd.r_valid && rd.r_ready && rd.r_last),
      .in_data (rd.cmd_tag),
      .pick    (pick_rd),
      .tracking(rd_tracking),
      .ahead   (rd_ahead),
      .data    (rd_tag),
      .level   (rd_level)
  );

  // ===========================================================================
  // Write burst FIFO view
  // ===========================================================================

  localparam int BurstBody = OUTSTANDING - 1;

  logic                  w_in_register;
  logic [LevelWidth-1:0] w_entry;
  logic [           3:0] w_body_index;
  logic [           3:0] w_entry_len;
  logic                  w_fifo_consistent;
  logic                  w_beat_consistent;
  logic                  w_tracked_consistent;

  assign w_in_register = axi.wvalid && axi.wlast;
  assign w_entry = aw_ahead - LevelWidth'(w_in_register);
  assign w_body_index = 4'(u_agent.u_wr.u_burst_fifo.read_pointer) + 4'(w_entry) - 4'd1;

  always_comb begin
    if (w_entry == '0) begin
      w_entry_len = u_agent.u_wr.burst_len;
    end else if (w_body_index >= 4'(BurstBody)) begin
      w_entry_len = u_agent.u_wr.u_burst_fifo.body[w_body_index-4'(BurstBody)][3:0];
    end else begin
      w_entry_len = u_agent.u_wr.u_burst_fifo.body[w_body_index][3:0];
    end
  end

  assign w_fifo_consistent = u_agent.u_wr.u_burst_fifo.count <= 4'(OUTSTANDING)
      && u_agent.u_wr.u_burst_fifo.out_valid == (u_agent.u_wr.u_burst_fifo.count != '0)
      && 4'(u_agent.u_wr.u_burst_fifo.body_count) == 4'(u_agent.u_wr.u_burst_fifo.count)
      - 4'(u_agent.u_wr.u_burst_fifo.out_valid)
      && 4'(u_agent.u_wr.u_burst_fifo.write_pointer) == (4'(u_agent.u_wr.u_burst_fifo.read_pointer)
      + 4'(u_agent.u_wr.u_burst_fifo.body_count) >= 4'(BurstBody) ?
      4'(u_agent.u_wr.u_burst_fifo.read_pointer) + 4'(u_agent.u_wr.u_burst_fifo.body_count)
      - 4'(BurstBody) : 4'(u_agent.u_wr.u_burst_fifo.read_pointer)
      + 4'(u_agent.u_wr.u_burst_fifo.body_count))
      && 32'(u_agent.u_wr.u_burst_fifo.read_pointer) < BurstBody;

  assign w_beat_consistent = beat_index <= 8'd15
      && (axi.wvalid || u_agent.u_wr.beat_count == beat_index[3:0])
      && (!axi.wvalid || axi.wlast || u_agent.u_wr.beat_count == beat_index[3:0] + 4'd1)
      && (!w_in_register || u_agent.u_wr.beat_count == '0)
      && (!axi.wvalid || axi.wlast || u_agent.u_wr.burst_valid
      && beat_index[3:0] < u_agent.u_wr.burst_len)
      && (!u_agent.u_wr.burst_valid || u_agent.u_wr.beat_count <= u_agent.u_wr.burst_len)
      && (u_agent.u_wr.burst_valid || u_agent.u_wr.beat_count == '0)
      && (u_agent.u_wr.burst_valid || w_in_register || beat_index == '0);

  assign w_tracked_consistent = !aw_tracking || aw_ahead < aw_level && aw_len <= 8'd15
      && (aw_ahead != '0 || !w_in_register || beat_index == aw_len)
      && (aw_ahead == '0 && w_in_register || w_entry_len == aw_len[3:0]);

  // ===========================================================================
  // Read path view
  // ===========================================================================

  // The FIFO's level, pointers and valid flag agree.
  function automatic logic fifo_ok(input int depth, input int count, input logic out_valid,
                                   input int body_count, input int read_pointer,
                                   input int write_pointer);
    int body_depth;
    int next_write;
    body_depth = depth - 1;
    next_write = read_pointer + body_count;
    if (next_write >= body_depth) begin
      next_write = next_write - body_depth;
    end
    return count <= depth && out_valid == (count != 0) && body_count == count - int'(out_valid)
        && read_pointer < body_depth && write_pointer == next_write;
  endfunction

  localparam int BeatW = MemDataW + RdTagW + 1;
  localparam int CmdW = 1 + SliceIdxW + SliceRowW + BeatOffW + BurstLenW + RdTagW;

  logic             r_fifos_ok;
  logic             r_tags_ok;
  logic [      7:0] r_ends;
  logic [BeatW-1:0] r_beat_entry;
  logic [     11:0] r_burst_entry;
  logic [ CmdW-1:0] r_cmd_entry;
  int               r_index;

  assign r_fifos_ok = fifo_ok(
      2,
      int'(u_agent.u_rd.u_beat_fifo.count),
      u_agent.u_rd.u_beat_fifo.out_valid,
      int'(u_agent.u_rd.u_beat_fifo.body_count),
      int'(u_agent.u_rd.u_beat_fifo.read_pointer),
      int'(u_agent.u_rd.u_beat_fifo.write_pointer)
  ) && fifo_ok(
      OUTSTANDING,
      int'(u_agent.u_rd.u_burst_fifo.count),
      u_agent.u_rd.u_burst_fifo.out_valid,
      int'(u_agent.u_rd.u_burst_fifo.body_count),
      int'(u_agent.u_rd.u_burst_fifo.read_pointer),
      int'(u_agent.u_rd.u_burst_fifo.write_pointer)
  ) && fifo_ok(
      2,
      int'(u_agent.u_rd.u_cmd_fifo.count),
      u_agent.u_rd.u_cmd_fifo.out_valid,
      int'(u_agent.u_rd.u_cmd_fifo.body_count),
      int'(u_agent.u_rd.u_cmd_fifo.read_pointer),
      int'(u_agent.u_rd.u_cmd_fifo.write_pointer)
  ) && 32'(u_agent.u_rd.u_burst_fifo.count) == 32'(reads_open);

  // Every place a read command can be, oldest first: beats for the parser,
  // bursts the memory has accepted, the address register, the split and
  // product stages, and the command queue.
  localparam int Places = 2 + OUTSTANDING + 3 + 2;

  logic [Places-1:0] r_present;
  logic [Places-1:0] r_end;
  logic [RdTagW-1:0] r_tag      [Places];
  logic              r_open;
  logic [RdTagW-1:0] r_open_tag;

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      r_beat_entry = entry == 0 ? u_agent.u_rd.u_beat_fifo.out_data
          : u_agent.u_rd.u_beat_fifo.body[0];
      r_present[entry] = entry < int'(u_agent.u_rd.u_beat_fifo.count);
      r_end[entry] = r_beat_entry[BeatW-1];
      r_tag[entry] = r_beat_entry[MemDataW+:RdTagW];
    end

    for (int entry = 0; entry < OUTSTANDING; entry++) begin
      r_index = int'(u_agent.u_rd.u_burst_fifo.read_pointer) + entry - 1;
      if (r_index >= OUTSTANDING - 1) begin
        r_index = r_index - (OUTSTANDING - 1);
      end
      r_burst_entry = 12'(entry == 0 ? u_agent.u_rd.u_burst_fifo.out_data
          : u_agent.u_rd.u_burst_fifo.body[r_index[2:0]]);
      r_present[2+entry] = entry < int'(u_agent.u_rd.u_burst_fifo.count);
      r_end[2+entry] = r_burst_entry[RdTagW];
      r_tag[2+entry] = r_burst_entry[RdTagW-1:0];
    end

    r_present[2+OUTSTANDING] = axi.arvalid;
    r_end[2+OUTSTANDING] = u_agent.u_rd.ar_cmd_last;
    r_tag[2+OUTSTANDING] = u_agent.u_rd.ar_tag;

    r_present[3+OUTSTANDING] = u_agent.u_rd.u_burst.item_valid && !u_agent.u_rd.u_burst.item_marker;
    r_end[3+OUTSTANDING] = 1'b1;
    r_tag[3+OUTSTANDING] = u_agent.u_rd.u_burst.item_side;

    r_present[4+OUTSTANDING] = u_agent.u_rd.u_burst.product_valid
        && !u_agent.u_rd.u_burst.product_marker;
    r_end[4+OUTSTANDING] = 1'b1;
    r_tag[4+OUTSTANDING] = u_agent.u_rd.u_burst.product_side;

    for (int entry = 0; entry < 2; entry++) begin
      r_cmd_entry = entry == 0 ? u_agent.u_rd.u_cmd_fifo.out_data : u_agent.u_rd.u_cmd_fifo.body[0];
      r_present[5+OUTSTANDING+entry] = entry < int'(u_agent.u_rd.u_cmd_fifo.count)
          && r_cmd_entry[CmdW-1] == 1'b0;
      r_end[5+OUTSTANDING+entry] = 1'b1;
      r_tag[5+OUTSTANDING+entry] = r_cmd_entry[RdTagW-1:0];
    end
  end

  // Count the command ends. A beat or burst that does not end its command
  // carries the tag of the end that follows it, and the tracked command's
  // places carry its tag.
  always_comb begin
    r_ends     = '0;
    r_tags_ok  = 1'b1;
    r_open     = 1'b0;
    r_open_tag = '0;
    for (int place = 0; place < Places; place++) begin
      if (r_present[place]) begin
        if (r_open && r_tag[place] != r_open_tag) begin
          r_tags_ok = 1'b0;
        end
        if (rd_tracking && r_ends == 8'(rd_ahead) && r_tag[place] != rd_tag) begin
          r_tags_ok = 1'b0;
        end
        if (r_end[place]) begin
          r_ends = r_ends + 8'd1;
          r_open = 1'b0;
        end else begin
          r_open     = 1'b1;
          r_open_tag = r_tag[place];
        end
      end
    end
    if (r_open) begin
      r_tags_ok = 1'b0;
    end
  end

  // ===========================================================================
  // Row ownership
  // ===========================================================================

  logic shared_row;

  always_comb begin
    shared_row = 1'b0;
    for (int enc = 0; enc < OPEN_ROWS; enc++) begin
      for (int dec = 0; dec < OPEN_ROWS; dec++) begin
        if (u_agent.u_enc_rows.valid[enc] && u_agent.u_dec_rows.valid[dec]
            && u_agent.u_enc_rows.row[enc] == u_agent.u_dec_rows.row[dec]) begin
          shared_row = 1'b1;
        end
      end
    end
  end

  logic wr_passes;
  logic rd_passes;

  assign wr_passes = u_agent.wr_head_taken && u_agent.wr_head_data;
  assign rd_passes = u_agent.rd_head_taken && u_agent.rd_head_data;

  if (GROUP == 0 || GROUP == 1) begin : g_rows
    a_rows_disjoint :
    assert property (@(posedge clk) !live || !shared_row);

    a_read_row_not_written :
    assert property (@(posedge clk) !live || !rd_passes || !u_agent.enc_has_rd_row);

    a_write_row_not_read :
    assert property (@(posedge clk) !live || !wr_passes || !u_agent.dec_has_wr_row);

    a_one_row_one_side :
    assert property (@(posedge clk) !live || !(wr_passes && rd_passes
        && u_agent.wr_head_row == u_agent.rd_head_row));
  end

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================

  if (GROUP == 0 || GROUP == 2 || GROUP == 4 || GROUP == 5 || GROUP == 7) begin : g_outstanding
    a_writes_open :
    assert property (@(posedge clk) !live || writes_open <= 8'(OUTSTANDING));

    a_reads_open :
    assert property (@(posedge clk) !live || reads_open <= 8'(OUTSTANDING));

    // Helper invariants for induction: each credit is a burst in the address
    // register or one the memory has accepted and not answered.
    a_write_credits :
    assert property (@(posedge clk) !live || 8'(u_agent.u_wr.u_burst.pending) == writes_open
        + 8'(axi.awvalid) && 32'(u_agent.u_wr.u_burst.pending) <= OUTSTANDING);

    a_read_credits :
    assert property (@(posedge clk) !live || 8'(u_agent.u_rd.u_burst.pending) == reads_open
        + 8'(axi.arvalid) && 32'(u_agent.u_rd.u_burst.pending) <= OUTSTANDING);

    a_answerable :
    assert property (@(posedge clk) !live || writes_open == writes_answerable + 8'(aw_level)
        && writes_answerable <= writes_open);

    a_write_bursts :
    assert property (@(posedge clk) !live || 32'(aw_level) == 32'(u_agent.u_wr.u_burst_fifo.count)
        + 32'(axi.wvalid && axi.wlast));
  end

  // ===========================================================================
  // Write slot credits
  // ===========================================================================

  // The source charges two slots for each write command. A command waiting
  // in the agent holds both, a burst issued holds one, and the second half
  // of a split command holds one of its command's two.
  localparam int WrCmdW = $bits(sch_wr_cmd_e) + SliceIdxW + SliceRowW + BeatOffW + BurstLenW;

  logic [       5:0] slots_charged;
  logic [       3:0] writes_waiting;
  logic [       3:0] writes_in_places;
  logic              wr_write_taken;
  logic              wr_command_issued;
  logic [WrCmdW-1:0] wr_cmd_entry;
  logic              wr_cmd_fifo_ok;

  assign wr_write_taken = wr.cmd_valid && wr.cmd_ready
      && (wr.cmd_type == WrData || wr.cmd_type == WrZero);
  assign wr_command_issued = u_agent.u_wr.u_burst.burst_load && u_agent.u_wr.u_burst.burst_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_charged  <= '0;
      writes_waiting <= '0;
    end else begin
      slots_charged  <= slots_charged + (wr_write_taken ? 6'd2 : 6'd0);
      writes_waiting <= writes_waiting + 4'(wr_write_taken) - 4'(wr_command_issued);
    end
  end

  // write commands in the command FIFO and the two address stages
  always_comb begin
    writes_in_places = 4'(u_agent.u_wr.u_burst.product_valid
        && !u_agent.u_wr.u_burst.product_marker) + 4'(u_agent.u_wr.u_burst.item_valid
        && !u_agent.u_wr.u_burst.item_marker);
    for (int entry = 0; entry < 2; entry++) begin
      wr_cmd_entry = entry == 0 ? u_agent.u_wr.u_cmd_fifo.out_data
          : u_agent.u_wr.u_cmd_fifo.body[0];
      if (entry < int'(u_agent.u_wr.u_cmd_fifo.count) && wr_cmd_entry[WrCmdW-1] == 1'b0) begin
        writes_in_places = writes_in_places + 4'd1;
      end
    end
  end

  assign wr_cmd_fifo_ok = fifo_ok(
      2,
      int'(u_agent.u_wr.u_cmd_fifo.count),
      u_agent.u_wr.u_cmd_fifo.out_valid,
      int'(u_agent.u_wr.u_cmd_fifo.body_count),
      int'(u_agent.u_wr.u_cmd_fifo.read_pointer),
      int'(u_agent.u_wr.u_cmd_fifo.write_pointer)
  );

  if (GROUP == 0 || GROUP == 2 || GROUP == 7) begin : g_slots
    // The limit less the charges is exactly the slots that neither a burst
    // nor a waiting command holds, so the source never counts a slot free
    // that the agent still uses.
    a_slot_credits :
    assert property (@(posedge clk) !live || wr.slot_limit - slots_charged
        == 6'(OUTSTANDING) - 6'(u_agent.u_wr.u_burst.pending) - 6'(2 * writes_waiting)
        + 6'(u_agent.u_wr.u_burst.second));

    // Helper invariants for induction
    a_writes_waiting :
    assert property (@(posedge clk) !live || writes_waiting == writes_in_places && wr_cmd_fifo_ok);

    a_second_half :
    assert property (@(posedge clk) !live || !u_agent.u_wr.u_burst.second
        || u_agent.u_wr.u_burst.item_valid && !u_agent.u_wr.u_burst.item_marker);
  end

  // ===========================================================================
  // Zero fills and write slots
  // ===========================================================================

  // Proven apart, because it assumes that the source sends a zero fill only
  // while two slots are free for it, as the mux does.
  if (GROUP == 7) begin : g_zero_credit
    localparam int Places = 4;

    logic signed [       5:0] source_free;
    logic        [Places-1:0] place_write;
    logic        [Places-1:0] place_zero;
    logic        [       3:0] writes_to    [Places];
    logic                     zero_room_ok;

    assign source_free = wr.slot_limit - slots_charged;

    always_comb begin
      if (live && wr_cmd_valid && wr_cmd_type == WrZero) begin
        assume (source_free >= 6'sd2);
      end
    end

    // the address stages and the command FIFO, oldest first
    always_comb begin
      place_write[0] = u_agent.u_wr.u_burst.item_valid && !u_agent.u_wr.u_burst.item_marker;
      place_zero[0]  = place_write[0] && u_agent.u_wr.u_burst.item_side[0];
      place_write[1] = u_agent.u_wr.u_burst.product_valid && !u_agent.u_wr.u_burst.product_marker;
      place_zero[1]  = place_write[1] && u_agent.u_wr.u_burst.product_side[0];
      for (int entry = 0; entry < 2; entry++) begin
        logic [WrCmdW-1:0] bits;
        bits = entry == 0 ? u_agent.u_wr.u_cmd_fifo.out_data : u_agent.u_wr.u_cmd_fifo.body[0];
        place_write[2+entry] = entry < int'(u_agent.u_wr.u_cmd_fifo.count)
            && bits[WrCmdW-1] == 1'b0;
        place_zero[2+entry] = place_write[2+entry] && bits[WrCmdW-2];
      end
      zero_room_ok = 1'b1;
      for (int place = 0; place < Places; place++) begin
        writes_to[place] = (place == 0 ? 4'd0 : writes_to[place-1]) + 4'(place_write[place]);
        if (place_zero[place] && 32'(u_agent.u_wr.u_burst.pending) + 2 * 32'(writes_to[place])
            - 32'(u_agent.u_wr.u_burst.second) > OUTSTANDING) begin
          zero_room_ok = 1'b0;
        end
      end
    end

    // A zero fill in the split stage always has a credit, so it never holds
    // up the data commands behind it.
    a_zero_credit :
    assert property (@(posedge clk) !live || !place_zero[0] || u_agent.u_wr.u_burst.credit);

    // Helper invariant for induction: the bursts issued and the writes up to
    // each waiting zero fill fit the slots.
    a_zero_room :
    assert property (@(posedge clk) !live || zero_room_ok);
  end

  // ===========================================================================
  // Burst form and 4 KB pages
  // ===========================================================================

  if (GROUP == 0 || GROUP == 3 || GROUP == 4) begin : g_pages
    a_aw_page :
    assert property (@(posedge clk) !live || !axi.awvalid || axi.awlen <= 8'd15
        && axi.awaddr[3:0] == '0 && 9'(axi.awaddr[11:4]) + 9'(axi.awlen) < 9'd256);

    a_ar_page :
    assert property (@(posedge clk) !live || !axi.arvalid || axi.arlen <= 8'd15
        && axi.araddr[3:0] == '0 && 9'(axi.araddr[11:4]) + 9'(axi.arlen) < 9'd256);
  end

  // ===========================================================================
  // Write data against its address
  // ===========================================================================

  if (GROUP == 0 || GROUP == 4) begin : g_write_data
    a_w_after_aw :
    assert property (@(posedge clk) !live || !axi.wvalid || aw_level != '0);

    // Helper invariants for induction, which tie the tracked burst to its
    // place in the agent's burst FIFO and the shadow beat to the agent's own.
    a_write_fifo :
    assert property (@(posedge clk) !live || w_fifo_consistent);

    a_write_beat :
    assert property (@(posedge clk) !live || w_beat_consistent);

    a_write_tracked :
    assert property (@(posedge clk) !live || w_tracked_consistent);

    a_wlast_place :
    assert property (@(posedge clk) !live || !axi.wvalid || !aw_tracking || aw_ahead != '0
        || beat_index <= aw_len && axi.wlast == (beat_index == aw_len));
  end

  // ===========================================================================
  // Read data against its command
  // ===========================================================================

  if (GROUP == 0 || GROUP == 5) begin : g_read_data
    a_r_after_cmd :
    assert property (@(posedge clk) !live || !rd.r_valid || rd_level != '0);

    // Helper invariants for induction
    a_read_fifos :
    assert property (@(posedge clk) !live || r_fifos_ok);

    a_read_ends :
    assert property (@(posedge clk) !live || r_ends == 8'(rd_level) && (!rd_tracking
        || rd_ahead < rd_level));

    a_read_tags :
    assert property (@(posedge clk) !live || r_tags_ok);

    a_r_tag :
    assert property (@(posedge clk) !live || !rd.r_valid || !rd_tracking || rd_ahead != '0
        || rd.r_tag == rd_tag);
  end

  // ===========================================================================
  // Burst addresses
  // ===========================================================================

  // Checked to a bounded depth only. No helper invariants tie the address
  // pipeline to the tracked command, and the full-width product stalled the
  // solver, so the frame is kept small.
  if (GROUP == 6) begin : g_addresses
    // a small frame: eight slices of under 64 beats
    localparam int SmallSlices = 8;
    localparam int SmallSliceBeats = 64;

    logic                                        started_late = 1'b0;
    sch_fmt_t                                    fmt_held;
    logic                                        cmd_tracking;
    logic     [                  LevelWidth-1:0] cmd_ahead;
    logic     [                  LevelWidth-1:0] cmd_level;
    logic     [SliceIdxW+BeatOffW+BurstLenW-1:0] cmd_bits;
    logic     [                   SliceIdxW-1:0] cmd_slice;
    logic     [                    BeatOffW-1:0] cmd_beat;
    logic     [                   BurstLenW-1:0] cmd_len;
    logic                                        cmd_passes;
    logic                                        mid;
    logic     [                            27:0] next_beat;
    logic     [                   BurstLenW-1:0] remaining;
    logic     [                            27:0] slice_start;
    logic     [                            27:0] burst_start;
    logic     [                            27:0] burst_offset;
    logic                                        at_head;

    // configuration held, and every command within its slice region
    always_ff @(posedge clk) begin
      started_late <= started;
      fmt_held     <= enc_fmt;
    end

    always_comb begin
      if (started_late) begin
        assume (enc_fmt == fmt_held);
      end
      assume (enc_fmt.slice_beats < BeatOffW'(SmallSliceBeats));
      if (wr_cmd_valid && (wr_cmd_type == WrData || wr_cmd_type == WrZero)) begin
        assume (32'(wr_cmd_beat) + 32'(wr_cmd_len) < 32'(enc_fmt.slice_beats));
        assume (wr_cmd_slice < SliceIdxW'(SmallSlices));
      end
    end

    assign cmd_passes = wr.cmd_valid && wr.cmd_ready && (wr.cmd_type == WrData
        || wr.cmd_type == WrZero);

    sch_fifo_track #(
        .WIDTH(SliceIdxW + BeatOffW + BurstLenW),
        .DEPTH(TRACK_DEPTH)
    ) u_cmd_track (
        .clk     (clk),
        .rst_n   (rst_n),
        .push    (cmd_passes),
        .pop     (aw_fire && u_agent.u_wr.aw_cmd_last),
        .in_data ({wr.cmd_slice, wr.cmd_beat, wr.cmd_len}),
        .pick    (pick_aw),
        .tracking(cmd_tracking),
        .ahead   (cmd_ahead),
        .data    (cmd_bits),
        .level   (cmd_level)
    );

    assign {cmd_slice, cmd_beat, cmd_len} = cmd_bits;
    assign at_head = cmd_tracking && cmd_ahead == '0;
    assign slice_start = enc_fmt.fm_base[31:4] + 28'(cmd_slice) * 28'(enc_fmt.slice_beats);
    assign burst_start = axi.awaddr[31:4];
    assign burst_offset = burst_start - slice_start;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mid <= 1'b0;
      end else if (at_head && aw_fire) begin
        mid       <= !u_agent.u_wr.aw_cmd_last;
        next_beat <= burst_start + 28'(axi.awlen) + 28'd1;
        remaining <= cmd_len - BurstLenW'(axi.awlen) - 1'b1;
      end
    end

    // the command's first burst starts at its beat in its slice
    a_first_address :
    assert property (@(posedge clk) !live || !at_head || !axi.awvalid || mid
        || burst_offset == 28'(cmd_beat));

    // a second burst follows the first and carries the rest
    a_second_address :
    assert property (@(posedge clk) !live || !at_head || !axi.awvalid || !mid
        || burst_start == next_beat && u_agent.u_wr.aw_cmd_last
        && axi.awlen == 8'(remaining));

    // a single burst carries every beat, a first one only some
    a_lengths :
    assert property (@(posedge clk) !live || !at_head || !axi.awvalid || mid
        || (u_agent.u_wr.aw_cmd_last ? axi.awlen == 8'(cmd_len) : axi.awlen < 8'(cmd_len)));

    // every burst lies within the slice region
    a_slice_range :
    assert property (@(posedge clk) !live || !at_head || !axi.awvalid
        || 32'(burst_offset) + 32'(axi.awlen) < 32'(enc_fmt.slice_beats));
  end

endmodule
