// ============================================================================
// ofg_trg_bucket_fv.sv
// Formal harness of one regulator bucket
// ============================================================================

module ofg_trg_bucket_fv (
    input wire       clk,
    input wire       rst_n,
    input wire       set,
    input wire [7:0] set_sigma,
    input wire [7:0] set_num,
    input wire [7:0] set_den,
    input wire       candidate,
    input wire       candidate_draws,
    input wire       halt,
    input wire       close_ready,
    input wire       tready
);

  // ==========================================================================
  // Output stage
  // ==========================================================================
  // The stage presents one trigger, confirm or cancel, and a trigger admitted
  // while a confirm or cancel is held waits behind it. A presented or waiting
  // trigger still owes one token of each bucket it draws on, so admission of
  // a second one needs two tokens. A halt closes admission and withdraws the
  // waiting trigger, which then owes nothing.
  reg        stage_valid_q;
  reg        stage_trigger_q;
  reg        stage_draws_q;
  reg        wait_valid_q;
  reg        wait_draws_q;

  wire [7:0] tokens;
  wire [7:0] fraction;
  wire [7:0] sigma;
  wire [7:0] num;
  wire [7:0] den;

  wire       stage_free = !stage_valid_q || tready;
  wire       withdraw = wait_valid_q && halt;
  wire       wait_take = wait_valid_q && !halt;
  wire       stage_trigger = stage_valid_q && stage_trigger_q;
  wire       stage_take = stage_trigger && tready && stage_draws_q;
  wire       owed = (stage_trigger && stage_draws_q) || (wait_valid_q && wait_draws_q);
  wire       busy = wait_valid_q || (stage_trigger && !tready);
  wire       ready = (|tokens[7:1]) || (tokens[0] && !owed);
  wire       admit = candidate && !halt && !busy && (!candidate_draws || ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q   <= 1'b0;
      stage_trigger_q <= 1'b0;
      stage_draws_q   <= 1'b0;
      wait_valid_q    <= 1'b0;
      wait_draws_q    <= 1'b0;
    end else begin
      if (stage_free) begin
        stage_valid_q   <= wait_take || admit || close_ready;
        stage_trigger_q <= wait_take || admit;
        stage_draws_q   <= wait_take ? wait_draws_q : admit && candidate_draws;
      end
      wait_valid_q <= !stage_free && (wait_valid_q || admit) && !halt;
      if (!stage_free && admit) begin
        wait_draws_q <= candidate_draws;
      end
    end
  end

  ofg_trg_bucket u_bucket (
      .clk      (clk),
      .rst_n    (rst_n),
      .set      (set),
      .set_sigma(set_sigma),
      .set_num  (set_num),
      .set_den  (set_den),
      .take     (stage_take),
      .tokens   (tokens),
      .fraction (fraction),
      .sigma    (sigma),
      .num      (num),
      .den      (den)
  );

  // ==========================================================================
  // Window deficit
  // ==========================================================================
  // deficit is max(den * A - num * t) over the windows ending now, so
  // deficit <= den * sigma bounds every window by sigma + rho * t. A trigger
  // admitted or presented before a reg_set is left out of the count, until it
  // takes its token or is withdrawn.
  reg  [19:0] deficit_q;
  reg         settle_q;

  wire [19:0] added = (stage_take && !settle_q) ? {12'd0, den} : 20'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= 20'd0;
      settle_q  <= 1'b0;
    end else if (set) begin
      deficit_q <= 20'd0;
      settle_q  <= (owed && !stage_take && !withdraw) || (admit && candidate_draws);
    end else begin
      if ((stage_take || withdraw) && settle_q) begin
        settle_q <= 1'b0;
      end
      deficit_q <= (deficit_q + added > {12'd0, num}) ? deficit_q + added - {12'd0, num} : 20'd0;
    end
  end

  // ==========================================================================
  // Environment and properties
  // ==========================================================================
  // The credit products use the low bits only, which the range assertion
  // keeps exact, so the induction never meets a wide multiplier.
  wire [8:0] credit_used = {2'd0, deficit_q[6:0]} + {5'd0, fraction[3:0]} +
      {1'd0, {3'd0, den[3:0]} * {4'd0, tokens[2:0]}};
  wire [8:0] credit_full = {1'd0, {3'd0, den[3:0]} * {4'd0, sigma[2:0]}};

  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !init_q);
    if (set) begin
      assume (set_den != 8'd0 && set_num <= set_den);
      assume (set_sigma <= 8'd7 && set_den <= 8'd10);
    end
    if (rst_n) begin
      f_stream_bound : assert (deficit_q <= {12'd0, den} * {12'd0, sigma});
      f_tokens_sigma : assert (tokens <= sigma);
      f_fraction_den : assert (fraction < den);
      f_fraction_full : assert (tokens != sigma || fraction == 8'd0);
      f_rate_args : assert (den != 8'd0 && num <= den);
      f_owed_token : assert (!owed || settle_q || tokens != 8'd0);
      f_settle_owed : assert (!settle_q || owed);
      f_wait_close : assert (!wait_valid_q || (stage_valid_q && !stage_trigger_q));
      f_ranges : assert (sigma <= 8'd7 && den <= 8'd10 && deficit_q < 20'd128);
      f_credit : assert (credit_used <= credit_full);
    end
  end

endmodule
