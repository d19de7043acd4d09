// Fabric testbench settings

package tb_fabric_pkg;

  // Line choice
  typedef enum int unsigned {
    LINES_POOL   = 0,
    LINES_UNIQUE = 1
  } line_mode_e;

  // Command mix
  typedef enum int unsigned {
    MIX_ALL       = 0,
    MIX_READS     = 1,
    MIX_DATA_ONLY = 2
  } cmd_mix_e;

  // Agent behaviour of one phase; rates are per mille and per cycle
  typedef struct packed {
    logic        generate_new;
    logic        hold_beats;
    line_mode_e  line_mode;
    cmd_mix_e    cmd_mix;
    int unsigned line_base;
    int unsigned pool_lines;
    int unsigned new_rate;
    int unsigned change_rate;
    int unsigned back_inval_rate;
    int unsigned notice_rate;
    int unsigned mem_entries;
    int unsigned beat_delay_max;
    logic        solo;
    int unsigned solo_agent;
    int unsigned solo_line_base;
  } tb_knobs_t;

  localparam int unsigned Entries = 12;
  localparam int unsigned MshrEntries = 8;

endpackage
