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

    // Write of one whole line, encoded and registered, then written in a cycle without a read
    // of its way
    input  logic                        bank_data_wr_load_i,
    output logic                        data_bank_wr_ready_o,
    output logic                        data_bank_wr_busy_o,
    output logic                        data_bank_wr_fire_o,
    output logic                        data_bank_wr_flipped_o,
    output logic [L2SetW-1:0]           data_bank_wr_set_o,
    output logic [L2WayW-1:0]           data_bank_wr_way_o,
    input logic     [L2SetW-1:0] bank_data_wr_set_i,
    input logic     [L2WayW-1:0] bank_data_wr_way_i,
    input l2_line_t              bank_data_wr_line_i,
    input  logic [L2LineWords-1:0][CodeW-1:0] bank_data_wr_flip_i
);

  logic [L2LineWords-1:0][      CodeW-1:0] wr_code;
  logic [L2LineWords-1:0][CodeW-1:0] wr_code_clean;
  logic                              stage_valid_q;
  logic                              stage_flipped_q;
  logic [L2SetW-1:0]                 stage_set_q;
  logic [L2WayW-1:0]                 stage_way_q;
  logic [L2LineW-1:0]                stage_data_q;
  logic [L2CheckRowW-1:0]            stage_check_q;
  logic                              stage_fire;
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

  // Hold the encoded line until its way is free of reads
  assign stage_fire = stage_valid_q &&
                      !(bank_data_rd_en_i && (bank_data_rd_way_i == stage_way_q));
  assign data_bank_wr_ready_o   = !stage_valid_q || stage_fire;
  assign data_bank_wr_busy_o    = stage_valid_q;
  assign data_bank_wr_fire_o    = stage_fire;
  assign data_bank_wr_flipped_o = stage_flipped_q;
  assign data_bank_wr_set_o     = stage_set_q;
  assign data_bank_wr_way_o     = stage_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (bank_data_wr_load_i || stage_fire) begin
      stage_valid_q <= bank_data_wr_load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bank_data_wr_load_i) begin
      stage_flipped_q <= (bank_data_wr_flip_i != '0);
      stage_set_q     <= bank_data_wr_set_i;
      stage_way_q     <= bank_data_wr_way_i;
      stage_data_q    <= wr_data;
      stage_check_q   <= wr_check;
    end
  end

  // Place one data array and one check array per way
  for (genvar w = 0; w < L2Ways; w++) begin : gen_way
    logic way_rd;
    logic way_wr;

    assign way_rd = bank_data_rd_en_i && (bank_data_rd_way_i == L2WayW'(w));
    assign way_wr = stage_fire && (stage_way_q == L2WayW'(w));

    tsd_ram_sp #(
        .Depth(L2Sets),
        .Width(L2LineW)
    ) u_data_ram (
        .clk_i  (clk_i),
        .req_i  (way_rd || way_wr),
        .we_i   (way_wr),
        .addr_i (way_wr ? stage_set_q : bank_data_rd_set_i),
        .wdata_i(stage_data_q),
        .rdata_o(rd_data[w])
    );

    tsd_ram_sp #(
        .Depth(L2Sets),
        .Width(L2CheckRowW)
    ) u_check_ram (
        .clk_i  (clk_i),
        .req_i  (way_rd || way_wr),
        .we_i   (way_wr),
        .addr_i (way_wr ? stage_set_q : bank_data_rd_set_i),
        .wdata_i(stage_check_q),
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
