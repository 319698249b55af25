// Result normalizer

module um_pe_norm
  import um_pkg::*;
#(
    parameter int unsigned WIDTH = FIX_W
) (
    input  logic                    clk_i,
    input  logic        [WIDTH-1:0] magnitude_i,
    input  logic                    negative_i,
    input  logic signed [     11:0] ref_i,
    input  logic                    zero_i,
    input  logic                    copy_i,
    output um_flt_t                 result_o
);

  localparam int unsigned COUNT_W = $clog2(WIDTH + 1);
  localparam int unsigned LEAD = WIDTH - 1;
  localparam int unsigned COPY_COUNT = LEAD - FIX_FRAC;
  localparam int unsigned GUARD = LEAD - FLT_FRAC_W - 1;

  // Count leading zeros
  logic [COUNT_W-1:0] count;

  um_pe_lzc #(
      .WIDTH(WIDTH)
  ) u_lzc (
      .value_i(magnitude_i),
      .count_o(count)
  );

  // Register the count twice
  // The shifter and the exponent take separate copies of the count, since
  // the shifter alone loads it heavily. The reference takes its constant
  // offset here.
  logic        [  WIDTH-1:0] magnitude_q1;
  logic        [COUNT_W-1:0] count_q1;
  logic        [COUNT_W-1:0] count_exp_q1;
  logic                      negative_q1;
  logic signed [       11:0] base_q1;
  logic                      zero_q1;
  logic                      copy_q1;

  always_ff @(posedge clk_i) begin
    magnitude_q1 <= magnitude_i;
    negative_q1  <= negative_i;
    base_q1      <= ref_i + 12'(COPY_COUNT);
    zero_q1      <= zero_i || (!copy_i && magnitude_i == '0);
    copy_q1      <= copy_i;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    count_q1     <= copy_i ? COUNT_W'(COPY_COUNT) : count;
    count_exp_q1 <= copy_i ? COUNT_W'(COPY_COUNT) : count;
  end

  // Shift leading one to top
  // The exponent is formed for both outcomes of the rounding carry, and so
  // are its range checks, so the last stage only picks.
  logic        [WIDTH-1:0] shifted_q2;
  logic        [      7:0] exp_q2;
  logic        [      7:0] exp_up_q2;
  logic signed [     11:0] exp_next;
  logic        [      1:0] low_q2;
  logic        [      1:0] high_q2;
  logic                    negative_q2;
  logic                    zero_q2;
  logic                    copy_q2;

  assign exp_next = base_q1 - 12'(count_exp_q1);

  always_ff @(posedge clk_i) begin
    shifted_q2  <= magnitude_q1 << count_q1;
    exp_q2      <= exp_next[7:0];
    exp_up_q2   <= exp_next[7:0] + 8'd1;
    low_q2      <= {exp_next < 12'sd0, exp_next < 12'sd1};
    high_q2     <= {exp_next > 12'sd254, exp_next > 12'sd255};
    negative_q2 <= negative_q1;
    zero_q2     <= zero_q1;
    copy_q2     <= copy_q1;
  end

  // Round, flush or saturate
  // The increment of the fraction is split at the half word, the upper half
  // formed for both carries, and the carry out of the fraction picks the
  // exponent.
  localparam int unsigned FRAC_HALF = FLT_FRAC_W / 2;

  logic [          FLT_FRAC_W-1:0] fraction;
  logic                            guard;
  logic                            sticky;
  logic                            increment;
  logic                            carry;
  logic                            low;
  logic                            high;

  (* keep *)logic [             FRAC_HALF:0] next_low;
  (* keep *)logic [FLT_FRAC_W-FRAC_HALF-1:0] next_high;
  logic [          FLT_FRAC_W-1:0] next_fraction;

  assign fraction = shifted_q2[LEAD-1-:FLT_FRAC_W];
  assign guard = shifted_q2[GUARD];
  assign sticky = shifted_q2[GUARD-1:0] != '0;
  assign increment = guard && (sticky || fraction[0]);
  assign next_low = {1'b0, fraction[FRAC_HALF-1:0]} + (FRAC_HALF + 1)'(1);
  assign next_high = fraction[FLT_FRAC_W-1:FRAC_HALF] + (FLT_FRAC_W - FRAC_HALF)'(1);
  assign next_fraction = {
    next_low[FRAC_HALF] ? next_high : fraction[FLT_FRAC_W-1:FRAC_HALF], next_low[FRAC_HALF-1:0]
  };
  assign carry = increment && fraction == '1;
  assign low = carry ? low_q2[1] : low_q2[0];
  assign high = carry ? high_q2[1] : high_q2[0];

  always_ff @(posedge clk_i) begin
    if (copy_q2) begin
      result_o <= '{sign: negative_q2, exponent: exp_q2, fraction: fraction};
    end else if (zero_q2 || low) begin
      result_o <= FLT_ZERO;
    end else if (high) begin
      result_o <= '{sign: negative_q2, exponent: '1, fraction: '1};
    end else begin
      result_o <= '{
          sign: negative_q2,
          exponent: carry ? exp_up_q2 : exp_q2,
          fraction: increment ? next_fraction : fraction
      };
    end
  end

endmodule
