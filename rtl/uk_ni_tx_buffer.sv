// Retransmission buffer with SECDED, its resend read pointers and two-word decode buffer.
module uk_ni_tx_buffer
  import uk_pkg::*;
  import uk_ni_tx_pkg::*;
#(
    localparam int unsigned WordWidth = $clog2(MaxPayloadBeats)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotWidth-1:0] slot_i,  // slot of the worm being sent

    // WRITE
    input logic                 write_enable_i,
    input logic [WordWidth-1:0] write_word_i,
    input logic [DataWidth-1:0] write_data_i,

    // RESEND READ
    input  logic                      first_read_i,  // word 0 while the head waits for the link
    input  logic [     SlotWidth-1:0] first_slot_i,
    input  logic                      start_i,       // head granted, word 0 counts
    input  logic                      active_i,      // sender in its resend state
    input  logic [BeatCountWidth-1:0] length_i,
    input  logic                      abort_i,
    input  logic                      word_pop_i,
    output logic                      word_valid_o,
    output logic                      word_fail_o,
    output logic [     DataWidth-1:0] word_data_o
);

  localparam int unsigned SyndromeWidth = EccWidth - 1;

  logic [BeatCountWidth-1:0] issue_count_q;  // buffer words read in this resend
  logic ram_valid_q;
  logic [1:0] decode_count_q;
  logic [1:0][DataWidth:0] decode_q;  // {fail, data}, head at 0
  logic ram_write_enable_q;
  logic [RamAddrWidth-1:0] ram_write_addr_q;
  logic [RamWidth-1:0] ram_write_data_q;

  logic [RamAddrWidth-1:0] ram_write_addr;
  logic [RamWidth-1:0] ram_write_data;
  logic ram_read_enable;
  logic [RamAddrWidth-1:0] ram_read_addr;
  logic [RamWidth-1:0] ram_read_data;
  logic decode_load;
  logic [DataWidth-1:0] corrected_data;
  logic corrected_fail;

  // SECDED CORRECTION
  // Syndrome columns come from the encoder, so the two cannot disagree.
  function automatic logic [DataWidth:0] secded_correct(input logic [RamWidth-1:0] word);
    logic [DataWidth-1:0] data;
    logic [SyndromeWidth-1:0] syndrome;
    logic overall;
    logic data_hit;
    logic fail;
    data = word[DataWidth-1:0];
    syndrome = SyndromeWidth'(secded_encode(data)) ^ word[DataWidth+:SyndromeWidth];
    overall = ^word;
    data_hit = 1'b0;
    for (int bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (syndrome == SyndromeWidth'(secded_encode(DataWidth'(1) << bit_index))) begin
        data[bit_index] = ~data[bit_index];
        data_hit = 1'b1;
      end
    end
    if (!overall) begin
      fail = (syndrome != '0);
    end else begin
      fail = !data_hit && ((syndrome & (syndrome - 1'b1)) != '0);
    end
    return {fail, data};
  endfunction

  // WRITE PORT
  // A slot holds 16 words at {slot, word}. Port A writes a cycle after the word is sent.
  assign ram_write_addr = {slot_i, write_word_i};
  assign ram_write_data = {secded_encode(write_data_i), write_data_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_write_enable_q <= 1'b0;
    end else begin
      ram_write_enable_q <= write_enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_enable_i) begin
      ram_write_addr_q <= ram_write_addr;
      ram_write_data_q <= ram_write_data;
    end
  end

  // READ POINTERS
  // Port B reads word 0 while a resend or copy waits for the link, and then runs ahead of the
  // link into a two-word buffer. Neither port depends on the link grant of the same cycle.
  assign word_valid_o = (decode_count_q != '0);
  assign word_fail_o = decode_q[0][DataWidth];
  assign word_data_o = decode_q[0][DataWidth-1:0];
  assign decode_load = ram_valid_q && (decode_count_q != 2'd2);
  assign ram_read_enable = first_read_i ||
                           (active_i && (issue_count_q < length_i) &&
                            ((2'(ram_valid_q) + decode_count_q) != 2'd3));
  assign ram_read_addr = first_read_i ? {first_slot_i, WordWidth'(0)} :
                                        {slot_i, issue_count_q[WordWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_count_q <= '0;
      ram_valid_q <= 1'b0;
      decode_count_q <= '0;
    end else begin
      if (start_i) begin
        issue_count_q <= BeatCountWidth'(1);
      end else if (active_i && ram_read_enable) begin
        issue_count_q <= issue_count_q + 1'b1;
      end

      // The read of word 0 counts only when the head has gone
      if (abort_i) begin
        ram_valid_q <= 1'b0;
      end else if (start_i || (active_i && ram_read_enable)) begin
        ram_valid_q <= 1'b1;
      end else if (decode_load) begin
        ram_valid_q <= 1'b0;
      end

      if (abort_i) begin
        decode_count_q <= '0;
      end else if (decode_load && !word_pop_i) begin
        decode_count_q <= decode_count_q + 1'b1;
      end else if (word_pop_i && !decode_load) begin
        decode_count_q <= decode_count_q - 1'b1;
      end
    end
  end

  // DECODE BUFFER
  always_ff @(posedge clk_i) begin
    if (word_pop_i) begin
      decode_q[0] <= (decode_load && (decode_count_q == 2'd1)) ?
                     {corrected_fail, corrected_data} : decode_q[1];
      if (decode_load && (decode_count_q == 2'd2)) begin
        decode_q[1] <= {corrected_fail, corrected_data};
      end
    end else if (decode_load) begin
      if (decode_count_q == '0) begin
        decode_q[0] <= {corrected_fail, corrected_data};
      end else begin
        decode_q[1] <= {corrected_fail, corrected_data};
      end
    end
  end

  assign {corrected_fail, corrected_data} = secded_correct(ram_read_data);

  uk_ram_2p #(
      .Words    (RamWords),
      .Width    (RamWidth),
      .AddrWidth(RamAddrWidth)
  ) u_ram (
      .clk_i         (clk_i),
      .write_enable_i(ram_write_enable_q),
      .write_addr_i  (ram_write_addr_q),
      .write_data_i  (ram_write_data_q),
      .read_enable_i (ram_read_enable),
      .read_addr_i   (ram_read_addr),
      .read_data_o   (ram_read_data)
  );

endmodule
