dv/model/jr_model.cpp
dv/model/jr_model_cluster.cpp
dv/model/jr_model_column.cpp
dv/model/jr_model_command.cpp
dv/model/jr_model_output.cpp
dv/model/jr_model_region.cpp
