+incdir+rtl
rtl/bsu_pkg.sv
rtl/bsu_scheduler.sv
rtl/bsu_scorer_lane.sv
rtl/bsu_scorer.sv
dv/unit/engine/tb_engine_scheduler.sv
dv/unit/engine/tb_engine_scorer.sv
dv/unit/engine/tb_engine.sv
