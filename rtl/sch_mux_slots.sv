// =============================================================================
// sch_mux_slots.sv : per-slice decoder slot model
// =============================================================================

module sch_mux_slots
  import sch_pkg::*;
  import sch_mux_pkg::*;
#(
    parameter bit SCH_HAS_10BIT = 1'b1
) (
    input  sch_mux_slot_context_t                                held_context,
    output sch_mux_slot_context_t                                next_context,
    input  logic                                                 slice_start,
    input  logic                  [          1:0]                step,
    input  logic                  [  HdrLenW-1:0]                hdr_len,
    input  logic                  [CompCount-1:0][GroupLenW-1:0] len,
    input  logic                  [  BudgetW-1:0]                budget,
    input  logic                                                 depth10,
    output logic                  [ SubCount-1:0][          1:0] grant,
    output logic                  [ SubCount-1:0][    SlotW-1:0] first_slot,
    output logic                  [    SlotW-1:0]                slot_before,
    output logic                  [    SlotW-1:0]                slot_after
);

  localparam int MaxGrant = 1 + 2 * CompCount;
  localparam int GrantSumW = 3;
  localparam int FillSumW = FillW + 1;

  sch_mux_slot_context_t current;
  sch_mux_slot_context_t updated;

  // ===========================================================================
  // Context of the step's slice
  // ===========================================================================

  always_comb begin
    if (slice_start) begin
      current.fill = '0;
      current.next = '0;
      current.room = budget;
    end else begin
      current = held_context;
    end
  end

  assign slot_before = current.next;

  // ===========================================================================
  // Visits
  // ===========================================================================

  logic [GrantSumW-1:0]                available;
  logic [ SubCount-1:0][          1:0] wanted;
  logic [ SubCount-1:0][GrantSumW-1:0] offset;
  logic [GrantSumW-1:0]                granted;
  logic [    FillW-1:0]                comp_step;

  assign comp_step = FillW'(comp_max_step(depth10 && SCH_HAS_10BIT));

  // slots left inside the budget, counted up to the most one step can take
  always_comb begin
    available = '0;
    for (int k = 1; k <= MaxGrant; k++) begin
      if (current.room >= BudgetW'(WordW * k)) begin
        available = GrantSumW'(k);
      end
    end
  end

  always_comb begin
    wanted[SubH] = (step == 2'd0 && current.fill[SubH] < FillW'(HdrStep)) ? 2'd1 : 2'd0;
    for (int c = 1; c < SubCount; c++) begin
      if (current.fill[c] + FillW'(WordW) < comp_step) begin
        wanted[c] = 2'd2;
      end else if (current.fill[c] < comp_step) begin
        wanted[c] = 2'd1;
      end else begin
        wanted[c] = 2'd0;
      end
    end
  end

  always_comb begin
    logic [GrantSumW-1:0] left;
    left = available;
    for (int s = 0; s < SubCount; s++) begin
      offset[s] = available - left;
      grant[s]  = (GrantSumW'(wanted[s]) <= left) ? wanted[s] : left[1:0];
      left      = left - GrantSumW'(grant[s]);
    end
    granted = available - left;
  end

  for (genvar s = 0; s < SubCount; s++) begin : g_first
    assign first_slot[s] = current.next + SlotW'(offset[s]);
  end

  // ===========================================================================
  // Consumption and update
  // ===========================================================================

  always_comb begin
    logic [FillSumW-1:0] raised;
    logic [FillSumW-1:0] used;
    updated.next = current.next + SlotW'(granted);
    updated.room = current.room - BudgetW'(WordW) * BudgetW'(granted);
    for (int s = 0; s < SubCount; s++) begin
      raised = FillSumW'(current.fill[s]) + FillSumW'(WordW) * FillSumW'(grant[s]);
      if (s == int'(SubH)) begin
        used = (step == 2'd0) ? FillSumW'(hdr_len) : '0;
      end else begin
        used = FillSumW'(len[s-1]);
      end
      // a chunk longer than its fill only comes from a stream past its budget
      updated.fill[s] = (raised > used) ? FillW'(raised - used) : '0;
    end
  end

  assign slot_after   = updated.next;
  assign next_context = updated;

endmodule
