svr_sram_1p_model.sv
svr_sram_2p_model.sv
svr_sram_1p_macros.sv
svr_sram_2p_macros.sv
