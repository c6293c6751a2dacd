rtl/gdk_pkg.sv
rtl/gdk_best_choice.sv
