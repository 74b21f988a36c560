`verilator_config
// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

// Interface clock and reset ports serve the bound checkers only
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_*_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_*_if.sv" -match "*'rst_n'*"

// Reconstruction probes feed the testbench and the later neighbourhood store
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_rec_if.sv"

// Response IDs are fixed per direction and bit 0 of a response does not tell
// an error from OKAY, so neither is read
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_axi_if.sv" -match "*'bid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_axi_if.sv" -match "*'rid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_axi_if.sv" -match "*'bresp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_axi_if.sv" -match "*'rresp'*"

// The datasheet ignores the APB byte offset and protection bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_apb_if.sv" -match "*'paddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_apb_if.sv" -match "*'pprot'*"

// Block tags and codes travel whole between units, each of which reads only
// the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_step_if.sv" -match "*'tag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_pix_if.sv" -match "*'tag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_dblk_if.sv" -match "*'code'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_code_if.sv" -match "*'qp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_code_if.sv" -match "*'cost'*"

// The agent counts write beats from the burst length; the mux still marks
// the last beat for the checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_wr_if.sv" -match "*'w_last'*"

// The decision checker reads only the candidates that the build connects
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/sch_decide_chk.sv" -match "*'in_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/sch_decide_chk.sv" -match "*'in_offered'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/sch_decide_chk.sv" -match "*'held'*"

// The neighbourhood store reads only the position fields of a fed-back tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch_fb_if.sv" -match "*'tag'*"
