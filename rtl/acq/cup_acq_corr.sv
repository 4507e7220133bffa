// Running autocorrelation at lag 2,048 and energy over the last 4,096 samples.
module cup_acq_corr
  import cup_pkg::*;
  import cup_acq_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  eslot_t                  i_eslot,
    output logic                    o_valid,
    output logic                    o_primed,  // window holds samples since reset only
    output logic signed [ACC_W-1:0] o_p_re,
    output logic signed [ACC_W-1:0] o_p_im,
    output logic signed [ACC_W-1:0] o_energy,
    output tstamp_t                 o_t
);

  localparam int unsigned FILL_W = 13;
  localparam int unsigned ACC_HI_W = ACC_W - ACC_LO_W;
  localparam int unsigned TERM_SHIFT = 4;

  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic    first_full;   // r(n - 2048) is a sample since reset
    logic    second_full;  // r(n - 4096) is a sample since reset
    logic    primed;
    tstamp_t t;
  } tag_t;

  typedef struct packed {
    cplx16_t sample;
    tag_t    tag;
  } side2_t;

  // INPUT AND FILL COUNT
  logic                 in_valid_r;
  cplx16_t              in_sample_r;
  tag_t                 in_tag_r;
  logic    [FILL_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      fill_r     <= '0;
    end else begin
      in_valid_r <= i_eslot.slot.valid;
      if (i_eslot.slot.valid && fill_r != FILL_W'(2 * AC_LAG)) begin
        fill_r <= fill_r + FILL_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_eslot.slot.valid) begin
      in_sample_r          <= i_eslot.slot.gap ? '0 : i_eslot.slot.data;
      in_tag_r.t           <= i_eslot.slot.t;
      in_tag_r.first_full  <= fill_r >= FILL_W'(AC_LAG);
      in_tag_r.second_full <= fill_r >= FILL_W'(2 * AC_LAG);
      in_tag_r.primed      <= fill_r >= FILL_W'(AC_SPAN);
    end
  end

  // DELAY LINES
  logic    first_valid;
  cplx16_t first_new;
  cplx16_t first_old;
  tag_t    first_tag;
  logic    second_valid;
  cplx16_t second_new;
  cplx16_t second_old;
  side2_t  second_side;

  cup_acq_delay #(
      .SAMPLE_W($bits(cplx16_t)),
      .SIDE_W  ($bits(tag_t)),
      .LANES   (4),
      .DEPTH   (AC_LAG / 4)
  ) u_first (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (in_valid_r),
      .i_sample (in_sample_r),
      .i_side   (in_tag_r),
      .o_valid  (first_valid),
      .o_sample (first_new),
      .o_delayed(first_old),
      .o_side   (first_tag)
  );

  cup_acq_delay #(
      .SAMPLE_W($bits(cplx16_t)),
      .SIDE_W  ($bits(side2_t)),
      .LANES   (4),
      .DEPTH   (AC_LAG / 4)
  ) u_second (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (first_valid),
      .i_sample (first_old),
      .i_side   ({first_new, first_tag}),
      .o_valid  (second_valid),
      .o_sample (second_new),
      .o_delayed(second_old),
      .o_side   (second_side)
  );

  // MASK UNFILLED HISTORY
  // The second line returns the first line's output of 2,048 samples ago, so
  // masking both by the fill count keeps every subtracted term equal to the
  // term that was added.
  logic    mask_valid_r;
  cplx16_t x0_r;  // r(n)
  cplx16_t x1_r;  // r(n - 2048)
  cplx16_t x2_r;  // r(n - 4096)
  cplx16_t x0_new_r;  // r(n) where r(n - 2048) is a sample since reset, for the new term
  cplx16_t x1_old_r;  // r(n - 2048) where r(n - 4096) is one, for the old term
  tag_t    mask_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_valid_r <= 1'b0;
    end else begin
      mask_valid_r <= second_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (second_valid) begin
      x0_r       <= second_side.sample;
      x1_r       <= second_side.tag.first_full ? second_new : '0;
      x2_r       <= second_side.tag.second_full ? second_old : '0;
      x0_new_r   <= second_side.tag.first_full ? second_side.sample : '0;
      x1_old_r   <= second_side.tag.second_full ? second_new : '0;
      mask_tag_r <= second_side.tag;
    end
  end

  // PRODUCTS
  // The new and old terms read their own copies of r(n) and r(n - 2048), which
  // are zero where the term is zero anyway, so synthesis cannot join them with
  // x0 and x1 and no sample bit loads more than two multipliers.
  localparam int unsigned PRODUCTS = 12;

  typedef enum int unsigned {
    NEW_II,
    NEW_QQ,
    NEW_QI,
    NEW_IQ,
    OLD_II,
    OLD_QQ,
    OLD_QI,
    OLD_IQ,
    POW_I,
    POW_Q,
    GONE_I,
    GONE_Q
  } product_e;

  sample_t                    factor_a             [PRODUCTS];
  sample_t                    factor_b             [PRODUCTS];
  logic signed [        31:0] product              [PRODUCTS];
  logic                       half_valid_r;
  tag_t                       half_tag_r;
  logic                       prod_valid_r;
  tag_t                       prod_tag_r;
  logic        [PRODUCTS-1:0] product_valid_unused;

  assign factor_a = '{
          x1_r.i,
          x1_r.q,
          x1_r.i,
          x1_r.q,
          x1_old_r.i,
          x1_old_r.q,
          x1_old_r.q,
          x1_old_r.i,
          x0_r.i,
          x0_r.q,
          x2_r.i,
          x2_r.q
      };
  assign factor_b = '{
          x0_new_r.i,
          x0_new_r.q,
          x0_new_r.q,
          x0_new_r.i,
          x2_r.i,
          x2_r.q,
          x2_r.i,
          x2_r.q,
          x0_r.i,
          x0_r.q,
          x2_r.i,
          x2_r.q
      };

  for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
    cup_mul_split #(
        .A_W      (SAMPLE_W),
        .B_W      (SAMPLE_W),
        .PRODUCT_W(32)
    ) u_mul (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (mask_valid_r),
        .i_a      (factor_a[index]),
        .i_b      (factor_b[index]),
        .i_addend ('0),
        .o_valid  (product_valid_unused[index]),
        .o_product(product[index])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= 1'b0;
      prod_valid_r <= 1'b0;
    end else begin
      half_valid_r <= mask_valid_r;
      prod_valid_r <= half_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mask_valid_r) begin
      half_tag_r <= mask_tag_r;
    end
    if (half_valid_r) begin
      prod_tag_r <= half_tag_r;
    end
  end

  // TERMS
  // Terms are truncated by TERM_SHIFT bits. The same truncation on the way in
  // and out keeps the running sums exact.
  logic               term_valid_r;
  tag_t               term_tag_r;
  logic signed [32:0] new_re_r;
  logic signed [32:0] new_im_r;
  logic signed [32:0] old_re_r;
  logic signed [32:0] old_im_r;
  logic signed [32:0] pow_r;
  logic signed [32:0] gone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      term_tag_r <= prod_tag_r;
      new_re_r   <= 33'(product[NEW_II]) + 33'(product[NEW_QQ]);
      new_im_r   <= 33'(product[NEW_QI]) - 33'(product[NEW_IQ]);
      old_re_r   <= 33'(product[OLD_II]) + 33'(product[OLD_QQ]);
      old_im_r   <= 33'(product[OLD_QI]) - 33'(product[OLD_IQ]);
      pow_r      <= 33'(product[POW_I]) + 33'(product[POW_Q]);
      gone_r     <= 33'(product[GONE_I]) + 33'(product[GONE_Q]);
    end
  end

  // DIFFERENCES
  logic delta_valid_r;
  tag_t delta_tag_r;
  acc_t delta_re_r;
  acc_t delta_im_r;
  acc_t delta_energy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_valid_r <= 1'b0;
    end else begin
      delta_valid_r <= term_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (term_valid_r) begin
      delta_tag_r    <= term_tag_r;
      delta_re_r     <= (acc_t'(new_re_r) >>> TERM_SHIFT) - (acc_t'(old_re_r) >>> TERM_SHIFT);
      delta_im_r     <= (acc_t'(new_im_r) >>> TERM_SHIFT) - (acc_t'(old_im_r) >>> TERM_SHIFT);
      delta_energy_r <= (acc_t'(pow_r) >>> TERM_SHIFT) - (acc_t'(gone_r) >>> TERM_SHIFT);
    end
  end

  // RUNNING SUMS, LOW HALVES
  logic                low_valid_r;
  tag_t                low_tag_r;
  logic [ACC_LO_W-1:0] sum_re_lo_r;
  logic [ACC_LO_W-1:0] sum_im_lo_r;
  logic [ACC_LO_W-1:0] sum_energy_lo_r;
  logic [ACC_LO_W-1:0] out_re_lo_r;
  logic [ACC_LO_W-1:0] out_im_lo_r;
  logic [ACC_LO_W-1:0] out_energy_lo_r;
  logic                carry_re_r;
  logic                carry_im_r;
  logic                carry_energy_r;
  logic [ACC_HI_W-1:0] delta_re_hi_r;
  logic [ACC_HI_W-1:0] delta_im_hi_r;
  logic [ACC_HI_W-1:0] delta_energy_hi_r;
  logic [  ACC_LO_W:0] add_re_lo;
  logic [  ACC_LO_W:0] add_im_lo;
  logic [  ACC_LO_W:0] add_energy_lo;

  assign add_re_lo     = {1'b0, sum_re_lo_r} + {1'b0, delta_re_r[ACC_LO_W-1:0]};
  assign add_im_lo     = {1'b0, sum_im_lo_r} + {1'b0, delta_im_r[ACC_LO_W-1:0]};
  assign add_energy_lo = {1'b0, sum_energy_lo_r} + {1'b0, delta_energy_r[ACC_LO_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_valid_r     <= 1'b0;
      sum_re_lo_r     <= '0;
      sum_im_lo_r     <= '0;
      sum_energy_lo_r <= '0;
    end else begin
      low_valid_r <= delta_valid_r;
      if (delta_valid_r) begin
        sum_re_lo_r     <= add_re_lo[ACC_LO_W-1:0];
        sum_im_lo_r     <= add_im_lo[ACC_LO_W-1:0];
        sum_energy_lo_r <= add_energy_lo[ACC_LO_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (delta_valid_r) begin
      low_tag_r         <= delta_tag_r;
      out_re_lo_r       <= add_re_lo[ACC_LO_W-1:0];
      out_im_lo_r       <= add_im_lo[ACC_LO_W-1:0];
      out_energy_lo_r   <= add_energy_lo[ACC_LO_W-1:0];
      carry_re_r        <= add_re_lo[ACC_LO_W];
      carry_im_r        <= add_im_lo[ACC_LO_W];
      carry_energy_r    <= add_energy_lo[ACC_LO_W];
      delta_re_hi_r     <= delta_re_r[ACC_W-1:ACC_LO_W];
      delta_im_hi_r     <= delta_im_r[ACC_W-1:ACC_LO_W];
      delta_energy_hi_r <= delta_energy_r[ACC_W-1:ACC_LO_W];
    end
  end

  // RUNNING SUMS, HIGH HALVES
  logic [ACC_HI_W-1:0] sum_re_hi_r;
  logic [ACC_HI_W-1:0] sum_im_hi_r;
  logic [ACC_HI_W-1:0] sum_energy_hi_r;
  logic [ACC_HI_W-1:0] add_re_hi;
  logic [ACC_HI_W-1:0] add_im_hi;
  logic [ACC_HI_W-1:0] add_energy_hi;

  assign add_re_hi     = sum_re_hi_r + delta_re_hi_r + ACC_HI_W'(carry_re_r);
  assign add_im_hi     = sum_im_hi_r + delta_im_hi_r + ACC_HI_W'(carry_im_r);
  assign add_energy_hi = sum_energy_hi_r + delta_energy_hi_r + ACC_HI_W'(carry_energy_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid         <= 1'b0;
      sum_re_hi_r     <= '0;
      sum_im_hi_r     <= '0;
      sum_energy_hi_r <= '0;
    end else begin
      o_valid <= low_valid_r;
      if (low_valid_r) begin
        sum_re_hi_r     <= add_re_hi;
        sum_im_hi_r     <= add_im_hi;
        sum_energy_hi_r <= add_energy_hi;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (low_valid_r) begin
      o_p_re   <= {add_re_hi, out_re_lo_r};
      o_p_im   <= {add_im_hi, out_im_lo_r};
      o_energy <= {add_energy_hi, out_energy_lo_r};
      o_t      <= low_tag_r.t;
      o_primed <= low_tag_r.primed;
    end
  end

  // The predictions and the fill flags are not needed past this point
  logic unused_fields;

  assign unused_fields = ^{i_eslot.fcw, i_eslot.delay, i_eslot.slot.sw, low_tag_r.first_full,
                           low_tag_r.second_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_energy_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !o_energy[ACC_W-1])
  else $error("cup_acq_corr: negative energy sum");

  a_lines_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_valid |-> ##3 second_valid)
  else $error("cup_acq_corr: delay lines out of step");

  // Exact sums from a sample history, compared every 1,024 samples. This
  // checks that every term leaving the window equals the one that entered.
  localparam int unsigned CHECK_EVERY = 1024;

  cplx16_t     ref_samples   [$];
  longint      ref_terms_re  [$];
  longint      ref_terms_im  [$];
  longint      ref_powers    [$];
  longint      ref_due_re    [$];
  longint      ref_due_im    [$];
  longint      ref_due_energy[$];
  logic        ref_due_check [$];
  int unsigned ref_count;
  logic        ref_checked_r;
  logic        ref_match_r;

  always @(posedge i_clk) begin
    ref_checked_r <= 1'b0;
    if (!i_rst_n) begin
      ref_samples.delete();
      ref_terms_re.delete();
      ref_terms_im.delete();
      ref_powers.delete();
      ref_due_re.delete();
      ref_due_im.delete();
      ref_due_energy.delete();
      ref_due_check.delete();
      ref_count <= 0;
    end else begin
      if (in_valid_r) begin
        cplx16_t partner;
        longint  sum_re;
        longint  sum_im;
        longint  sum_energy;
        logic    check;
        ref_samples.push_front(in_sample_r);
        if (ref_samples.size() > AC_LAG + 1) begin
          void'(ref_samples.pop_back());
        end
        partner = (ref_samples.size() > AC_LAG) ? ref_samples[AC_LAG] : '0;
        ref_terms_re.push_front(
            (longint'(in_sample_r.i) * partner.i + longint'(in_sample_r.q) * partner.q) >>>
            TERM_SHIFT);
        ref_terms_im.push_front(
            (longint'(in_sample_r.q) * partner.i - longint'(in_sample_r.i) * partner.q) >>>
            TERM_SHIFT);
        ref_powers.push_front(
            (longint'(in_sample_r.i) * in_sample_r.i +
                               longint'(in_sample_r.q) * in_sample_r.q) >>> TERM_SHIFT);
        if (ref_terms_re.size() > AC_LAG) begin
          void'(ref_terms_re.pop_back());
          void'(ref_terms_im.pop_back());
        end
        if (ref_powers.size() > 2 * AC_LAG) begin
          void'(ref_powers.pop_back());
        end
        check = (ref_count % CHECK_EVERY) == CHECK_EVERY - 1;
        sum_re = 0;
        sum_im = 0;
        sum_energy = 0;
        if (check) begin
          foreach (ref_terms_re[k]) begin
            sum_re += ref_terms_re[k];
            sum_im += ref_terms_im[k];
          end
          foreach (ref_powers[k]) begin
            sum_energy += ref_powers[k];
          end
        end
        ref_due_re.push_back(sum_re);
        ref_due_im.push_back(sum_im);
        ref_due_energy.push_back(sum_energy);
        ref_due_check.push_back(check);
        ref_count <= ref_count + 1;
      end
      if (o_valid && ref_due_check.size() != 0) begin
        ref_checked_r <= ref_due_check[0];
        ref_match_r <= longint'(o_p_re) == ref_due_re[0] && longint'(o_p_im) == ref_due_im[0] &&
            longint'(o_energy) == ref_due_energy[0];
        void'(ref_due_check.pop_front());
        void'(ref_due_re.pop_front());
        void'(ref_due_im.pop_front());
        void'(ref_due_energy.pop_front());
      end
    end
  end

  a_exact_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_checked_r |-> ref_match_r)
  else $error("cup_acq_corr: running sums differ from the window sums");
`endif

endmodule
