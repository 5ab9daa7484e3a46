// ============================================================================
// ofg_trg_bucket.v
// One (sigma, rho) token bucket
// ============================================================================

module ofg_trg_bucket (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       set,
    input  wire [7:0] set_sigma,
    input  wire [7:0] set_num,
    input  wire [7:0] set_den,
    input  wire       take,
    output wire [7:0] tokens,
    output wire [7:0] fraction,
    output wire [7:0] sigma,
    output wire [7:0] num,
    output wire [7:0] den
);

  reg  [7:0] tokens_q;
  reg  [7:0] fraction_q;
  reg  [7:0] sigma_q;
  reg  [7:0] num_q;
  reg  [7:0] den_q;

  // ==========================================================================
  // Refill
  // ==========================================================================
  wire       below = tokens_q < sigma_q;
  wire [8:0] frac_sum = {1'b0, fraction_q} + {1'b0, num_q};
  wire       carry = (frac_sum >= {1'b0, den_q});
  wire [7:0] frac_wrap = frac_sum[7:0] - den_q;
  wire       grow = below & carry;

  wire [7:0] frac_grown = carry ? frac_wrap : frac_sum[7:0];

  // ==========================================================================
  // Take with floor
  // ==========================================================================
  // A take from an empty bucket leaves it at zero. It happens only for a
  // trigger that was already presented when reg_set lowered sigma.
  wire       empty = (tokens_q == 8'd0);
  wire       take_live = take & (grow | !empty);
  wire [7:0] tokens_run = tokens_q + {7'd0, grow} - {7'd0, take_live};
  wire [7:0] tokens_taken = tokens_q - {7'd0, take & !empty};

  // ==========================================================================
  // Update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q   <= 8'd0;
      fraction_q <= 8'd0;
      sigma_q    <= 8'd0;
      num_q      <= 8'd0;
      den_q      <= 8'd1;
    end else if (set) begin
      tokens_q   <= (tokens_taken > set_sigma) ? set_sigma : tokens_taken;
      fraction_q <= 8'd0;
      sigma_q    <= set_sigma;
      num_q      <= set_num;
      den_q      <= set_den;
    end else begin
      tokens_q   <= tokens_run;
      fraction_q <= (!below || tokens_run == sigma_q) ? 8'd0 : frac_grown;
    end
  end

  assign tokens   = tokens_q;
  assign fraction = fraction_q;
  assign sigma    = sigma_q;
  assign num      = num_q;
  assign den      = den_q;

endmodule
