dv/models/sch_sram_1p_model.sv
dv/models/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_256x48_c2_bm_bist.sv
