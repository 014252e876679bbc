BENCHES += partner
partner_TOP := wk_partner_tb
partner_F := dv/partner/partner.f
partner_TESTS := crc traffic faults link credits pace
partner_SEED := 1
# listed in the README known issues
partner_KNOWN_FAIL := pace
# UNUSEDPARAM, UNUSEDSIGNAL: the shared packages hold constants and fields of every bench
# DECLFILENAME, UNDRIVEN, BLKSEQ: the models keep several classes in one package, verilator does
# not follow their members through handles, and the models and the root port side of this bench
# update their own state with blocking assignments in clocked processes
partner_VFLAGS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME -Wno-UNDRIVEN -Wno-BLKSEQ
