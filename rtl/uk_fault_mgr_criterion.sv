// Pairwise fault-free interconnection capability criterion over the published labels.
module uk_fault_mgr_criterion
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumPairs = NumLabels * (NumLabels - 1) / 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  uk_label_t [NumLabels-1:0] labels_i,
    output logic      [ NumPairs-1:0] pair_fail_o
);

  localparam logic [AddrWidth-1:0] PortBits = AddrWidth'((1 << LogPorts) - 1);

  // LABEL DECODE
  logic [NumLabels-1:0]                 decode_valid_q;
  logic [NumLabels-1:0][StageWidth-1:0] decode_stage_q;
  logic [NumLabels-1:0][ AddrWidth-1:0] decode_link_q;
  logic [NumLabels-1:0][ AddrWidth-1:0] decode_care_q;  // link bits that the label fixes

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= '0;
      decode_stage_q <= '0;
      decode_link_q  <= '0;
      decode_care_q  <= '0;
    end else begin
      for (int unsigned label = 0; label < NumLabels; label++) begin
        decode_valid_q[label] <= labels_i[label].valid;
        decode_stage_q[label] <= labels_i[label].stage;
        decode_link_q[label] <= labels_i[label].link;
        decode_care_q[label] <= PortBits & ~box_dont_care(
            labels_i[label].box, labels_i[label].stage
        );
      end
    end
  end

  // PAIR EVALUATION
  // For labels A = (i, a) and B = (j, b) with j <= i, the pair fails when
  // a[m-1..i] = b[m-1..i] and a[j-1..1] ~a[0] = b[j-1..1] b[0], don't-care bits excluded.
  logic [NumPairs-1:0] pair_fail_d;

  for (genvar first = 0; first < NumLabels; first++) begin : g_first
    for (genvar second = first + 1; second < NumLabels; second++) begin : g_second
      localparam int unsigned PairIndex =
          first * (2 * NumLabels - first - 1) / 2 + second - first - 1;

      logic [StageWidth-1:0] high_stage;
      logic [StageWidth-1:0] low_stage;
      logic [ AddrWidth-1:0] care;
      logic [ AddrWidth-1:0] upper_bits;
      logic [ AddrWidth-1:0] lower_bits;
      logic [ AddrWidth-1:0] difference;

      always_comb begin
        if (decode_stage_q[first] >= decode_stage_q[second]) begin
          high_stage = decode_stage_q[first];
          low_stage  = decode_stage_q[second];
        end else begin
          high_stage = decode_stage_q[second];
          low_stage  = decode_stage_q[first];
        end
        care = decode_care_q[first] & decode_care_q[second];
        upper_bits = care & ~((AddrWidth'(1'b1) << high_stage) - 1'b1);
        lower_bits = care & ((AddrWidth'(1'b1) << low_stage) - 1'b1);
        difference = decode_link_q[first] ^ decode_link_q[second];
        pair_fail_d[PairIndex] = decode_valid_q[first] && decode_valid_q[second] &&
            ((difference & upper_bits) == '0) &&
            (((difference ^ AddrWidth'(1'b1)) & lower_bits) == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_fail_o <= '0;
    end else begin
      pair_fail_o <= pair_fail_d;
    end
  end

  // FUNCTIONS
  // A box label frees the bit that its box exchanges: bit `stage`, or bit 0 at stage m.
  function automatic logic [AddrWidth-1:0] box_dont_care(input logic box,
                                                         input logic [StageWidth-1:0] stage);
    if (!box) begin
      return '0;
    end
    if (32'(stage) == LogPorts) begin
      return AddrWidth'(1'b1);
    end
    return AddrWidth'(1'b1) << stage;
  endfunction

endmodule
