// L2 bank data and check-bit arrays

module tsd_l2_data
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read of one way, codewords out in the next cycle
    input  logic                              bank_data_rd_en_i,
    input  logic [     L2SetW-1:0]            bank_data_rd_set_i,
    input  logic [     L2WayW-1:0]            bank_data_rd_way_i,
    output logic [L2LineWords-1:0][CodeW-1:0] data_bank_rd_code_o,

    // Write of one whole line to another way
    input logic                  bank_data_wr_en_i,
    input logic     [L2SetW-1:0] bank_data_wr_set_i,
    input logic     [L2WayW-1:0] bank_data_wr_way_i,
    input l2_line_t              bank_data_wr_line_i,
    input  logic [L2LineWords-1:0][CodeW-1:0] bank_data_wr_flip_i
);

  logic [L2LineWords-1:0][      CodeW-1:0] wr_code;
  logic [L2LineWords-1:0][CodeW-1:0] wr_code_clean;
  logic [    L2LineW-1:0]                  wr_data;
  logic [L2CheckRowW-1:0]                  wr_check;
  logic [     L2WayW-1:0]                  rd_way_q;
  logic [     L2Ways-1:0][    L2LineW-1:0] rd_data;
  logic [     L2Ways-1:0][L2CheckRowW-1:0] rd_check;

  // Encode the line, a poisoned word as its poison codeword
  for (genvar i = 0; i < L2LineWords; i++) begin : gen_encode
    tsd_secded_enc u_encode (
        .data_i  (bank_data_wr_line_i.data[i*WordW+:WordW]),
        .poison_i(bank_data_wr_line_i.poison[i]),
        .code_o  (wr_code_clean[i])
    );
    assign wr_code[i] = wr_code_clean[i] ^ bank_data_wr_flip_i[i];
    assign wr_data[i*WordW+:WordW]    = wr_code[i][WordW-1:0];
    assign wr_check[i*CheckW+:CheckW] = wr_code[i][CodeW-1:WordW];
  end

  // Place one data array and one check array per way
  for (genvar w = 0; w < L2Ways; w++) begin : gen_way
    logic way_rd;
    logic way_wr;

    assign way_rd = bank_data_rd_en_i && (bank_data_rd_way_i == L2WayW'(w));
    assign way_wr = bank_data_wr_en_i && (bank_data_wr_way_i == L2WayW'(w));

    tsd_ram_sp #(
        .Depth(L2Sets),
        .Width(L2LineW)
    ) u_data_ram (
        .clk_i  (clk_i),
        .req_i  (way_rd || way_wr),
        .we_i   (way_wr),
        .addr_i (way_wr ? bank_data_wr_set_i : bank_data_rd_set_i),
        .wdata_i(wr_data),
        .rdata_o(rd_data[w])
    );

    tsd_ram_sp #(
        .Depth(L2Sets),
        .Width(L2CheckRowW)
    ) u_check_ram (
        .clk_i  (clk_i),
        .req_i  (way_rd || way_wr),
        .we_i   (way_wr),
        .addr_i (way_wr ? bank_data_wr_set_i : bank_data_rd_set_i),
        .wdata_i(wr_check),
        .rdata_o(rd_check[w])
    );
  end

  // Select the way that was read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_way_q <= '0;
    end else if (bank_data_rd_en_i) begin
      rd_way_q <= bank_data_rd_way_i;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < L2LineWords; i++) begin
      data_bank_rd_code_o[i] = {
        rd_check[rd_way_q][i*CheckW+:CheckW], rd_data[rd_way_q][i*WordW+:WordW]
      };
    end
  end

endmodule
