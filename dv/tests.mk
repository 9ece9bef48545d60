# Add a test as dv/<name>.f (paths from the repo root; top module = base name, or a C++ harness if it
# names a .cpp, with <name>.top = design top) plus TESTS += <name>. Optional: <name>.seeds, .timeout.

TESTS += unit/lib/tb_jr_lib
unit/lib/tb_jr_lib.seeds := 1 2 3

TESTS += unit/lib/tb_jr_fifo_cpp
unit/lib/tb_jr_fifo_cpp.top := jr_fifo
unit/lib/tb_jr_fifo_cpp.seeds := 1 2
