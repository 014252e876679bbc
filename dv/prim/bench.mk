BENCHES += prim
prim_TOP := wk_prim_tb
prim_F := dv/prim/prim.f
prim_TESTS := ram_1rw secded ecc_ram_traffic ecc_ram_errors ecc_ram_scrub ecc_ram_race \
  ecc_ram_wrap ecc_ram_reset ecc_ram_init ecc_ram_dbe_once ecc_ram_dbe_words tmr_reg lfsr lcrc crc16_dllp fifo
prim_SEED := 1
# UNUSEDSIGNAL: testbench loop counters and indices are ints of which only the low bits are used
# MULTIDRIVEN: upset injection writes rtl state from the testbench
prim_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-MULTIDRIVEN
