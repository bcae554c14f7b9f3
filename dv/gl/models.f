+incdir+dv/tb
+define+EH_SRAM_MACROS
dv/gl/eh_gl_sram_1p.sv
dv/gl/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
dv/gl/RM_IHPSG13_1P_1024x8_c2_bm_bist.sv
dv/gl/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
dv/gl/RM_IHPSG13_1P_512x8_c3_bm_bist.sv
dv/gl/RM_IHPSG13_2P_64x32_c2.sv
rtl/common/eh_sram_1p.sv
