// Coherence tracker smoke test, reduced build
+define+PB_CFG_SMALL
-f dv/bank/unit/tb_pb_coh.f
