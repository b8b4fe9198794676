+incdir+dv/tb/graph
dv/tb/graph/nb_tb_graph_pkg.sv
dv/tb/graph/tb_graph.sv
