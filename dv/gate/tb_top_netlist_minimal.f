+define+GDK_BUILD_MINIMAL
-f dv/gate/tb_top_netlist.f
