# Add a test as dv/<name>.f (paths from the repo root; top module = base name, or a C++ harness if it
# names a .cpp, with <name>.top = design top) plus TESTS += <name>. Optional: <name>.seeds, .timeout,
# and .scenarios := yes for a harness that lists its scenarios with +list=1 and runs one with +test=NAME.

TESTS += unit/lib/tb_jr_lib
unit/lib/tb_jr_lib.seeds := 1 2 3

TESTS += unit/lib/tb_jr_fifo_cpp
unit/lib/tb_jr_fifo_cpp.top := jr_fifo
unit/lib/tb_jr_fifo_cpp.seeds := 1 2

# Top-level C++ harness on the 2 x 8 slice: every CI scenario in one build, as
# the slice takes minutes to compile, and each scenario a run of its own
TESTS += top/jr_top_ci
top/jr_top_ci.top := jr_top
top/jr_top_ci.timeout := 2400
top/jr_top_ci.scenarios := yes

# Forced upsets of one and of two copies of a triplicated register
TESTS += top/jr_top_upset
top/jr_top_upset.top := jr_top

# Reference model self-tests (C++ only, around an empty top)
TESTS += model/test/test_model
model/test/test_model.top := jr_model_test_top
TESTS += model/test/test_model_random
model/test/test_model_random.top := jr_model_test_top
TESTS += model/test/test_model_toa
model/test/test_model_toa.top := jr_model_test_top
TESTS += model/test/test_model_cluster
model/test/test_model_cluster.top := jr_model_test_top

# Event builder and encoder unit testbenches
TESTS += unit/enc/tb_enc
unit/enc/tb_enc.seeds := 1 2 3
TESTS += unit/enc/tb_enc_cluster
unit/enc/tb_enc_cluster.seeds := 1 2 3
TESTS += unit/evb/tb_evb
unit/evb/tb_evb.seeds := 1 2

# Command decoder, trigger and register unit testbenches
TESTS += unit/cmd/tb_jr_cmd
unit/cmd/tb_jr_cmd.seeds := 1 2
TESTS += unit/cmd/tb_jr_cmd_phase
unit/cmd/tb_jr_cmd_phase.seeds := 1 2
TESTS += unit/trig/tb_jr_trig
unit/trig/tb_jr_trig.seeds := 1 2
TESTS += unit/cfg/tb_jr_cfg
unit/cfg/tb_jr_cfg.seeds := 1 2

# Output unit and monitoring unit testbenches
TESTS += unit/out/tb_jr_out
unit/out/tb_jr_out.seeds := 1 2 3
TESTS += unit/mon/tb_jr_mon
unit/mon/tb_jr_mon.seeds := 1 2
TESTS += unit/mon/tb_jr_mon_small
unit/mon/tb_jr_mon_small.seeds := 1 2

# Core column unit testbenches with real regions: 2 x 16 rows in triggered and in streaming mode,
# then the half segment and the full height in both modes
TESTS += unit/core_col/tb_core_col
unit/core_col/tb_core_col.seeds := 1 2
TESTS += unit/core_col/tb_core_col_stream
unit/core_col/tb_core_col_stream.seeds := 1 2
TESTS += unit/core_col/tb_core_col_8
unit/core_col/tb_core_col_8.seeds := 1 2 3
TESTS += unit/core_col/tb_core_col_96
unit/core_col/tb_core_col_96.timeout := 1800

# Pixel region unit testbench
TESTS += unit/pix_region/tb_pix_region
unit/pix_region/tb_pix_region.seeds := 1 2 3

# Region proof harness with a random environment
TESTS += formal/pix_region/tb_pix_region_formal_sim
formal/pix_region/tb_pix_region_formal_sim.seeds := 1 2 3

# Cluster stage proof harness with a random environment
TESTS += formal/enc_cluster/tb_enc_cluster_formal_sim
formal/enc_cluster/tb_enc_cluster_formal_sim.seeds := 1 2 3
