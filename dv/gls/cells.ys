# cell library for Verilator, from the Liberty functions
# the ICG has only a statetable and is skipped here, gls_icg.sv models it
read_liberty -ignore_miss_func {{LIB_DIR}}/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
read_liberty {{LIB_DIR}}/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz
read_liberty {{LIB_DIR}}/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz
read_liberty {{LIB_DIR}}/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz
read_liberty {{LIB_DIR}}/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
write_verilog -noattr {{OUT}}
