// Register header values through DPI-C

package tsd_regs_dpi_pkg;

  import "DPI-C" function int tsd_regs_build(int cores, int l2_build);
  import "DPI-C" function int tsd_regs_table_mismatches();
  import "DPI-C" function int tsd_regs_count();
  import "DPI-C" function string tsd_regs_name(int index);
  import "DPI-C" function int unsigned tsd_regs_offset(int index);
  import "DPI-C" function int unsigned tsd_regs_reset(int index);
  import "DPI-C" function int unsigned tsd_regs_defined(int index);
  import "DPI-C" function int unsigned tsd_regs_rw_mask(int index);
  import "DPI-C" function int unsigned tsd_regs_w1c_mask(int index);
  import "DPI-C" function int unsigned tsd_regs_wc_mask(int index);
  import "DPI-C" function int unsigned tsd_regs_w1s_mask(int index);
  import "DPI-C" function int unsigned tsd_regs_flags(int index);
  import "DPI-C" function int tsd_header_has(string name);
  import "DPI-C" function int unsigned tsd_header_value(string name);

  // Flags of a register row, as in the C table
  localparam int unsigned RegBuild = 32'h1;
  localparam int unsigned RegLog = 32'h2;

  typedef struct {
    string       name;
    int unsigned offset;
    int unsigned reset;
    int unsigned defined;
    int unsigned rw_mask;
    int unsigned w1c_mask;
    int unsigned wc_mask;
    int unsigned w1s_mask;
    int unsigned flags;
  } reg_row_t;

  // A constant of the header by name; a name the C table lacks stops the run
  function automatic int unsigned header(string name);
    if (tsd_header_has(name) == 0) $fatal(1, "the register header table has no %s", name);
    return tsd_header_value(name);
  endfunction

  function automatic reg_row_t reg_row(int index);
    reg_row_t row;
    row.name = tsd_regs_name(index);
    row.offset = tsd_regs_offset(index);
    row.reset = tsd_regs_reset(index);
    row.defined = tsd_regs_defined(index);
    row.rw_mask = tsd_regs_rw_mask(index);
    row.w1c_mask = tsd_regs_w1c_mask(index);
    row.wc_mask = tsd_regs_wc_mask(index);
    row.w1s_mask = tsd_regs_w1s_mask(index);
    row.flags = tsd_regs_flags(index);
    return row;
  endfunction

  // Index of the register at a byte offset, or -1
  function automatic int reg_index(int unsigned offset);
    for (int index = 0; index < tsd_regs_count(); index++) begin
      if (tsd_regs_offset(index) == offset) return index;
    end
    return -1;
  endfunction

endpackage
