BENCHES += partner
partner_TOP := wk_partner_tb
partner_F := dv/partner/partner.f
partner_TESTS := crc traffic faults link credits pace
partner_SEED := 1
# UNUSEDPARAM, UNUSEDSIGNAL: the shared packages hold constants and fields of every bench
# DECLFILENAME, UNDRIVEN, BLKSEQ: the models keep several classes in one package, verilator does
# not follow their members through handles, and the models and the root port side of this bench
# update their own state with blocking assignments in clocked processes
# the bench builds unoptimized, which saves more compile time (54 against 83 cpu seconds) than
# its tests lose (7 against 2 seconds); the last -CFLAGS option wins
partner_VFLAGS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME -Wno-UNDRIVEN -Wno-BLKSEQ \
  -CFLAGS -O0
