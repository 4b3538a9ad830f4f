// Component decoder lane

module acf_dec_lane
  import acf_pkg::*;
  import acf_gf_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    lane_in_valid,
    input  syn_t                    lane_in_syn,
    input  logic        [TAG_W-1:0] lane_in_tag,
    output logic                    lane_out_valid,
    output dec_result_t             lane_out_result,
    output logic        [TAG_W-1:0] lane_out_tag,
    output syn_t                    lane_out_syn
);

  // Locator classes, where CUBIC covers two and three errors
  typedef enum logic [1:0] {
    LOCATOR_EMPTY  = 2'd0,
    LOCATOR_SINGLE = 2'd1,
    LOCATOR_CUBIC  = 2'd2,
    LOCATOR_REJECT = 2'd3
  } locator_kind_e;

  localparam int unsigned STAGES = 5;

  typedef gf_t [MAX_FLIPS-1:0] gf_triple_t;
  typedef logic [MAX_FLIPS-1:0][POS_W-1:0] pos_triple_t;

  if (LANE_LAT != STAGES) begin : g_latency_check
    $error("acf_dec_lane has %0d stages but LANE_LAT is %0d", STAGES, LANE_LAT);
  end

  logic [LANE_LAT:1] valid_q;
  syn_t syn_q[LANE_LAT:1];
  logic [TAG_W-1:0] tag_q[LANE_LAT:1];

  // Advance valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LANE_LAT-1:1], lane_in_valid};
    end
  end

  // Carry syndrome and tag alongside
  always_ff @(posedge clk) begin
    if (lane_in_valid) begin
      syn_q[1] <= lane_in_syn;
      tag_q[1] <= lane_in_tag;
    end
    for (int stage = 2; stage <= LANE_LAT; stage++) begin
      if (valid_q[stage-1]) begin
        syn_q[stage] <= syn_q[stage-1];
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Stage 1: locator terms, class and the product D E
  //
  // With D = S1^3 + S3 and N = S1^2 S3 + S5 the locator is z^3 + S1 z^2 + (N / D) z + sigma3.
  // Substituting z = w + S1 leaves w^3 + (E / D) w + D with E = S1^2 D + N = S1^5 + S5,
  // so E needs one multiplier level and D E fits in the same stage.
  gf_t           s1_square;
  gf_t           s1_cube;
  gf_t           s1_fifth;
  gf_t           denominator;
  gf_t           numerator;
  gf_t           linear_numerator;
  logic          three_errors;
  locator_kind_e kind_stage1;

  gf_t           product_q1;
  gf_t           denominator_q1;
  gf_t           linear_numerator_q1;
  logic          three_errors_q1;
  locator_kind_e kind_q1;

  always_comb begin
    s1_square        = gf_square(lane_in_syn.s1);
    s1_cube          = gf_mul(s1_square, lane_in_syn.s1);
    s1_fifth         = gf_mul(gf_square(s1_square), lane_in_syn.s1);
    denominator      = s1_cube ^ lane_in_syn.s3;
    numerator        = gf_mul(s1_square, lane_in_syn.s3) ^ lane_in_syn.s5;
    linear_numerator = s1_fifth ^ lane_in_syn.s5;

    // Test sigma3 = (D^2 + S1 N) / D without dividing
    three_errors     = (gf_square(denominator) ^ gf_mul(lane_in_syn.s1, numerator)) != '0;

    // Classify, noting that S1^3 = S3 leaves at most one error and that E = 0 means S1^5 = S5
    if (denominator != '0) begin
      // E = 0 leaves w^3 = D with a single root. It needs no test here because the
      // zero inverse then gives c = 0, which the root table marks as not found.
      kind_stage1 = LOCATOR_CUBIC;
    end else if (lane_in_syn.s1 != '0) begin
      kind_stage1 = (linear_numerator == '0) ? LOCATOR_SINGLE : LOCATOR_REJECT;
    end else if (lane_in_syn.s5 != '0) begin
      kind_stage1 = LOCATOR_REJECT;
    end else begin
      kind_stage1 = LOCATOR_EMPTY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q1 <= LOCATOR_EMPTY;
    end else if (lane_in_valid) begin
      kind_q1 <= kind_stage1;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_in_valid) begin
      product_q1          <= gf_mul(denominator, linear_numerator);
      denominator_q1      <= denominator;
      linear_numerator_q1 <= linear_numerator;
      three_errors_q1     <= three_errors;
    end
  end

  // Stage 2: one inverse I = 1 / (D E) serves both divisions
  //
  // The root scale sqrt(E / D) is E sqrt(I) and the normalized constant c of y^3 + y + c,
  // with w = sqrt(E / D) y, is D^4 I sqrt(I).
  gf_t           product_inverse;
  gf_t           product_inverse_sqrt;

  gf_t           normalized_constant_q2;
  gf_t           root_scale_q2;
  logic          three_errors_q2;
  locator_kind_e kind_q2;

  acf_gf_inv_rom u_product_inv (
      .rom_addr(product_q1),
      .rom_data(product_inverse)
  );

  assign product_inverse_sqrt = gf_sqrt(product_inverse);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q2 <= LOCATOR_EMPTY;
    end else if (valid_q[1]) begin
      kind_q2 <= kind_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      normalized_constant_q2 <= gf_mul(
          gf_mul(gf_square(gf_square(denominator_q1)), product_inverse), product_inverse_sqrt
      );
      root_scale_q2 <= gf_mul(linear_numerator_q1, product_inverse_sqrt);
      three_errors_q2 <= three_errors_q1;
    end
  end

  // Stage 3: roots and locators
  cubic_roots_t  roots;
  gf_triple_t    normalized_roots;
  gf_triple_t    locator;
  locator_kind_e kind_stage3;

  gf_triple_t    locator_q3;
  logic          three_errors_q3;
  locator_kind_e kind_q3;

  acf_cubic_root_rom u_cubic_root (
      .rom_addr(normalized_constant_q2),
      .rom_data(roots)
  );

  always_comb begin
    normalized_roots = {roots.root_a ^ roots.root_b, roots.root_b, roots.root_a};

    // Map back with z = sqrt(E / D) y + S1
    for (int k = 0; k < MAX_FLIPS; k++) begin
      locator[k] = gf_mul(root_scale_q2, normalized_roots[k]) ^ syn_q[2].s1;
    end

    // Take a single error straight from S1
    if (kind_q2 == LOCATOR_SINGLE) begin
      locator    = '0;
      locator[0] = syn_q[2].s1;
    end

    kind_stage3 = (kind_q2 == LOCATOR_CUBIC && !roots.found) ? LOCATOR_REJECT : kind_q2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q3 <= LOCATOR_EMPTY;
    end else if (valid_q[2]) begin
      kind_q3 <= kind_stage3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      locator_q3      <= locator;
      three_errors_q3 <= three_errors_q2;
    end
  end

  // Stage 4: positions and range check
  locator_pos_t  [MAX_FLIPS-1:0] position;
  logic          [MAX_FLIPS-1:0] root_zero;
  logic                          out_of_range;
  logic          [          1:0] bch_count;
  locator_kind_e                 kind_stage4;

  pos_triple_t                   pos_q4;
  logic          [          1:0] root_zero_q4;
  logic          [          1:0] bch_count_q4;
  locator_kind_e                 kind_q4;

  for (genvar k = 0; k < MAX_FLIPS; k++) begin : g_log
    acf_gf_log_rom u_log (
        .rom_addr(locator_q3[k]),
        .rom_data(position[k])
    );
    assign root_zero[k] = (locator_q3[k] == '0);
  end

  // Reject locators in the shortened part, except the zero root of a two-error locator
  always_comb begin
    out_of_range = 1'b0;
    bch_count    = 2'd0;
    case (kind_q3)
      LOCATOR_SINGLE: begin
        out_of_range = !position[0].valid;
        bch_count    = 2'd1;
      end
      LOCATOR_CUBIC: begin
        for (int k = 0; k < MAX_FLIPS; k++) begin
          if (!root_zero[k] && !position[k].valid) out_of_range = 1'b1;
        end
        bch_count = three_errors_q3 ? 2'd3 : 2'd2;
      end
      default: ;
    endcase
    kind_stage4 = out_of_range ? LOCATOR_REJECT : kind_q3;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q4 <= LOCATOR_EMPTY;
    end else if (valid_q[3]) begin
      kind_q4 <= kind_stage4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int k = 0; k < MAX_FLIPS; k++) begin
        pos_q4[k] <= position[k].pos;
      end
      root_zero_q4 <= root_zero[1:0];
      bch_count_q4 <= bch_count;
    end
  end

  // Stage 5: pack positions and apply the overall parity
  pos_triple_t packed_pos;
  logic        parity_mismatch;
  dec_result_t result;

  dec_result_t result_q5;

  always_comb begin
    // Drop the zero root that a two-error locator carries
    packed_pos = pos_q4;
    case (kind_q4)
      LOCATOR_EMPTY: begin
        packed_pos = '0;
      end
      LOCATOR_SINGLE: begin
        packed_pos[1] = '0;
        packed_pos[2] = '0;
      end
      LOCATOR_CUBIC: begin
        if (bch_count_q4 == 2'd2) begin
          if (root_zero_q4[0]) packed_pos[0] = pos_q4[2];
          else if (root_zero_q4[1]) packed_pos[1] = pos_q4[2];
          packed_pos[2] = '0;
        end
      end
      default: ;
    endcase

    // Flip the overall parity bit when fewer than three errors leave P unmatched
    parity_mismatch = bch_count_q4[0] ^ syn_q[4].par;
    result = '0;
    if (kind_q4 != LOCATOR_REJECT && !(parity_mismatch && bch_count_q4 == 2'd3)) begin
      result.count = bch_count_q4 + {1'b0, parity_mismatch};
      result.pos   = packed_pos;
      if (parity_mismatch) result.pos[bch_count_q4] = POS_W'(PARITY_POS);
    end else begin
      result.fail = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      result_q5 <= result;
    end
  end

  assign lane_out_valid  = valid_q[LANE_LAT];
  assign lane_out_result = result_q5;
  assign lane_out_tag    = tag_q[LANE_LAT];
  assign lane_out_syn    = syn_q[LANE_LAT];

endmodule
