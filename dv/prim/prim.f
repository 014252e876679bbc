rtl/prim/wk_prim_pkg.sv
rtl/prim/wk_ram_macro.sv
rtl/prim/wk_ram_1rw.sv
rtl/prim/wk_secded_enc.sv
rtl/prim/wk_secded_dec.sv
rtl/prim/wk_ecc_ram.sv
rtl/prim/wk_tmr_reg.sv
rtl/prim/wk_lfsr.sv
rtl/prim/wk_lcrc_beat.sv
rtl/prim/wk_crc16_dllp.sv
rtl/prim/wk_fifo.sv
dv/macro/fakeram7_256x256.sv
dv/macro/fakeram7_256x32.sv
dv/macro/fakeram7_128x64.sv
dv/chk/wk_ram_1rw_chk.sv
dv/chk/wk_ecc_ram_chk.sv
dv/chk/wk_tmr_reg_chk.sv
dv/chk/wk_lfsr_chk.sv
dv/chk/wk_lcrc_beat_chk.sv
dv/chk/wk_fifo_chk.sv
dv/prim/wk_ram_1rw_upset.sv
dv/prim/wk_ram_1rw_exercise.sv
dv/prim/wk_ram_1rw_test.sv
dv/prim/wk_secded_exercise.sv
dv/prim/wk_secded_test.sv
dv/prim/wk_ecc_ram_exercise.sv
dv/prim/wk_ecc_ram_test.sv
dv/prim/wk_tmr_reg_test.sv
dv/prim/wk_lfsr_exercise.sv
dv/prim/wk_lfsr_test.sv
dv/prim/wk_crc_test.sv
dv/prim/wk_fifo_exercise.sv
dv/prim/wk_fifo_test.sv
+incdir+dv/chk
dv/prim/wk_prim_tb.sv
