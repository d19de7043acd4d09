// Cover bins shared by the covergroups

`ifndef TSD_COVER_BINS_SVH
`define TSD_COVER_BINS_SVH

// Stable line states
`define TSD_STABLE_STATE_BINS \
  bins ls_i = {LS_I}; \
  bins ls_s = {LS_S}; \
  bins ls_e = {LS_E}; \
  bins ls_o = {LS_O}; \
  bins ls_m = {LS_M};

// Every line state, the transient ones included
`define TSD_LINE_STATE_BINS \
  `TSD_STABLE_STATE_BINS \
  bins ls_fill = {LS_FILL}; \
  bins ls_upg_s = {LS_UPG_S}; \
  bins ls_upg_o = {LS_UPG_O}; \
  bins ls_copy_o = {LS_COPY_O}; \
  bins ls_copy_i = {LS_COPY_I};

// The seven bus commands that another agent's snoop can carry
`define TSD_SNOOP_COMMAND_BINS \
  bins read_shared = {CMD_READ_SHARED}; \
  bins read_unique = {CMD_READ_UNIQUE}; \
  bins upgrade = {CMD_UPGRADE}; \
  bins make_unique = {CMD_MAKE_UNIQUE}; \
  bins clean_shared = {CMD_CLEAN_SHARED}; \
  bins clean_invalid = {CMD_CLEAN_INVALID}; \
  bins make_invalid = {CMD_MAKE_INVALID};

`endif
