BENCHES += ingress
ingress_TOP := wk_ingress_tb
ingress_F := dv/ingress/ingress.f
ingress_TESTS := route_window route_id malformed unsupported messages err_fatal_codes poisoned lcrc \
  overflow credits contain fc_init2 reset random back_to_back
ingress_SEED := 1
# the unit is the top of its bench, so the interface signals that only other units drive or read
# are undriven or unused here, and the shared package holds constants of every unit
ingress_VFLAGS := -Wno-UNDRIVEN -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM
