// Memory port and register block cover points

module tsd_axi_cover
  import tsd_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                read_beat_i,
  input logic [         1:0] read_resp_i,
  input logic [AxiUserW-1:0] read_user_i,
  input logic                write_beat_i,
  input logic [AxiUserW-1:0] write_user_i,
  input logic                write_done_i,
  input logic [         1:0] write_resp_i,
  input logic                apb_select_i
);

  read_slverr: cover property (@(posedge clk_i) rst_ni && read_beat_i
                              && (read_resp_i == AxiRespSlverr));
  read_decerr: cover property (@(posedge clk_i) rst_ni && read_beat_i
                              && (read_resp_i == AxiRespDecerr));
  read_poison: cover property (@(posedge clk_i) rst_ni && read_beat_i && (read_user_i != '0));
  write_poison: cover property (@(posedge clk_i) rst_ni && write_beat_i && (write_user_i != '0));
  write_error: cover property (@(posedge clk_i) rst_ni && write_done_i && write_resp_i[1]);
  apb_access_in_reset: cover property (@(posedge clk_i) !rst_ni && apb_select_i);

endmodule
