dv/sram/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_64x32_c2.sv
