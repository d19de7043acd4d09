-f rtl/macros.f
-f rtl/tsd_bus_only.f
-f rtl/checkers.f
-f dv/tb/tsd_tb_files.f
