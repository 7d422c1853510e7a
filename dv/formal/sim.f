+define+GRT_SMALL
+define+GRT_NARROW
+define+GRT_FORMAL_LEMMAS
+define+GRT_FORMAL_TAG_STATE
+define+GRT_FORMAL_TAG_ALLOC
+define+GRT_FORMAL_MAP_RECOVERY
dv/formal/grt_formal_pkg.sv
dv/formal/grt_formal_harness.sv
dv/formal/grt_formal_sim.sv
