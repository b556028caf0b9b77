// Epoch buffer RAM: port A writes or reads, port B reads, one cycle of read latency.
module uk_ls_ram
  import uk_ls_pkg::*;
(
    input  logic                              clk_i,
    input  uk_ls_ram_request_t                a_request_i,
    output logic               [RamWidth-1:0] a_data_o,
    input  uk_ls_ram_read_t                   b_request_i,
    output logic               [RamWidth-1:0] b_data_o
);

`ifdef UK_SRAM_MACRO
  // MACROS
  // One 1024x32 macro holds the data, two 1024x16 macros the rest of the word. Bit masks
  // are all ones and the BIST ports are tied off.
  localparam int unsigned WideWidth = 32;
  localparam int unsigned NarrowWidth = 16;

  logic a_read;
  logic a_write;

  assign a_read  = a_request_i.enable && !a_request_i.write;
  assign a_write = a_request_i.enable && a_request_i.write;

  RM_IHPSG13_2P_1024x32_c2_bm_bist u_wide (
      .A_CLK      (clk_i),
      .A_MEN      (a_request_i.enable),
      .A_WEN      (a_write),
      .A_REN      (a_read),
      .A_ADDR     (a_request_i.addr),
      .A_DIN      (a_request_i.data[WideWidth-1:0]),
      .A_DLY      (1'b1),
      .A_DOUT     (a_data_o[WideWidth-1:0]),
      .A_BM       ('1),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk_i),
      .B_MEN      (b_request_i.enable),
      .B_WEN      (1'b0),
      .B_REN      (b_request_i.enable),
      .B_ADDR     (b_request_i.addr),
      .B_DIN      ('0),
      .B_DLY      (1'b1),
      .B_DOUT     (b_data_o[WideWidth-1:0]),
      .B_BM       ('1),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
  );

  for (genvar part = 0; part < 2; part++) begin : g_narrow
    localparam int unsigned Low = WideWidth + part * NarrowWidth;

    RM_IHPSG13_2P_1024x16_c2_bm_bist u_narrow (
        .A_CLK      (clk_i),
        .A_MEN      (a_request_i.enable),
        .A_WEN      (a_write),
        .A_REN      (a_read),
        .A_ADDR     (a_request_i.addr),
        .A_DIN      (a_request_i.data[Low+:NarrowWidth]),
        .A_DLY      (1'b1),
        .A_DOUT     (a_data_o[Low+:NarrowWidth]),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk_i),
        .B_MEN      (b_request_i.enable),
        .B_WEN      (1'b0),
        .B_REN      (b_request_i.enable),
        .B_ADDR     (b_request_i.addr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (b_data_o[Low+:NarrowWidth]),
        .B_BM       ('1),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end
`else
  // BEHAVIORAL MODEL
  // A read of a word that port A writes in the same cycle returns the old word, as in the
  // macro, and a write returns no read data on port A.
  logic [RamWidth-1:0] storage_q[BufferDepth];

  always_ff @(posedge clk_i) begin
    if (a_request_i.enable && a_request_i.write) begin
      storage_q[a_request_i.addr] <= a_request_i.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_request_i.enable && !a_request_i.write) begin
      a_data_o <= storage_q[a_request_i.addr];
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_request_i.enable) begin
      b_data_o <= storage_q[b_request_i.addr];
    end
  end
`endif

endmodule
