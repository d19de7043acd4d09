# ASAP7 slow-corner libraries for synthesis and timing

set platform $::env(FLOW_HOME)/platforms/asap7
set libdir $platform/lib/NLDM
set macro_shapes {fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64}

# Read cells, macros and layers
proc read_asap7_libraries {} {
  global platform libdir macro_shapes
  set cells {}
  foreach group {AO INVBUF OA SIMPLE} {
    lappend cells [glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
  }
  lappend cells [glob $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
  set macros {}
  foreach shape $macro_shapes {
    lappend macros $libdir/$shape.lib
  }
  foreach lib [concat $cells $macros] {
    read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $lib
  }
  read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
  read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
  foreach shape $macro_shapes {
    read_lef -library $platform/lef/$shape.lef
  }
}
