-CFLAGS -O2
dv/model/test/jr_model_test_top.sv
dv/model/jr_model.cpp
dv/model/jr_model_command.cpp
dv/model/jr_model_region.cpp
dv/model/jr_model_cluster.cpp
dv/model/jr_model_column.cpp
dv/model/jr_model_output.cpp
dv/model/test/test_model_random.cpp
