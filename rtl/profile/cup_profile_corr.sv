// Loop terms of each profile and their power-weighted sums over each group of a frame.
module cup_profile_corr
  import cup_pkg::*;
  import cup_profile_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input loop_corr_t i_loop,
    input tl_state_t i_tl,
    input txs_t i_txs,
    input logic i_commit,
    input logic i_take,  // profile accepted, its symbol below
    input logic [SYMBOL_W-1:0] i_take_symbol,
    input logic i_store,  // profile accumulated with this weight
    input logic i_store_group,
    input logic [WEIGHT_W-1:0] i_weight,
    input logic i_clear,
    input logic i_close,
    output logic o_ready,
    output logic [GROUPS-1:0][30:0] o_sum_w,  // sum of the cut weights w'
    output logic [GROUPS-1:0][63:0] o_sum_u,  // sum of w' (u + 2^31), u in Q16.16
    output logic [GROUPS-1:0][63:0] o_sum_c,  // sum of w' (c + 2^31), c in Q16.16
    output logic [GROUPS-1:0][31:0] o_sum_n,  // sum of w' n
    output logic [30:0] o_late_weight,  // W_late and W_early + W_late, one scale
    output logic [30:0] o_frame_weight
);

  localparam int unsigned INDEX_W = $clog2(TABLE_DEPTH);
  localparam int unsigned SLOTS = 4;  // profile symbols in flight
  localparam int unsigned TOTAL_W = WEIGHT_W + INDEX_W + 1;
  localparam int unsigned TOTAL_LOW_W = 28;
  localparam int unsigned TOTALS = GROUPS + 1;  // early, late and frame
  localparam int unsigned FRAME_TOTAL = GROUPS;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned WEIGHT_CUT = 16;
  localparam int unsigned RATIO_CUT = 30;
  localparam int unsigned TERMS = 3;

  typedef enum logic [1:0] {
    TERM_U,
    TERM_C,
    TERM_N
  } term_e;

  // INPUT REGISTERS
  // Every input is registered once, so the snapshot logic starts from flops.
  logic commit_r;
  logic sample_valid_r;
  logic [SYMBOL_W-1:0] sample_symbol_r;
  logic loop_update_r;
  logic signed [31:0] loop_delay_r;
  logic tl_update_r;
  delay_t tl_rate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= 1'b0;
      sample_valid_r <= 1'b0;
      loop_update_r <= 1'b0;
      tl_update_r <= 1'b0;
      sample_symbol_r <= '0;
    end else begin
      commit_r <= i_commit;
      sample_valid_r <= i_txs.valid;
      sample_symbol_r <= i_txs.tag.symbol;
      loop_update_r <= i_loop.update;
      tl_update_r <= i_tl.update;
    end
  end

  always_ff @(posedge i_clk) begin
    loop_delay_r <= i_loop.delay[55:24];
    tl_rate_r <= i_tl.rate;
  end

  // LOOP STATE, Q16.16 delay and Q8.24 rate
  logic signed [31:0] delay_r;
  logic signed [31:0] delay0_r;
  logic signed [31:0] rate_r;
  logic [UPDATE_W-1:0] updates_r;

  function automatic logic signed [31:0] rate_q24(delay_t rate);
    logic signed [47:0] shifted;
    shifted = 48'(rate >>> 16);
    if (shifted > 48'sh7FFF_FFFF) begin
      return 32'sh7FFF_FFFF;
    end else if (shifted < -48'sh7FFF_FFFF) begin
      return -32'sh7FFF_FFFF;
    end
    return 32'(shifted);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r <= '0;
      delay0_r <= '0;
      rate_r <= '0;
      updates_r <= '0;
    end else begin
      if (loop_update_r) begin
        delay_r <= loop_delay_r;
      end
      if (tl_update_r) begin
        rate_r <= rate_q24(tl_rate_r);
      end
      if (commit_r) begin
        delay0_r  <= delay_r;
        updates_r <= UPDATE_W'(tl_update_r);
      end else if (tl_update_r && updates_r != '1) begin
        updates_r <= updates_r + 1'b1;
      end
    end
  end

  // SYMBOL SNAPSHOTS
  // Taken on the first emitted sample of each profile symbol, so they hold
  // the state in effect before any update of that cycle.
  typedef struct packed {
    logic signed [31:0]  delay_change;
    logic signed [31:0]  rate;
    logic [UPDATE_W-1:0] updates;
  } snapshot_t;

  snapshot_t [SLOTS-1:0] slot_r;
  logic [SLOTS-1:0] slot_valid_r;  // a slot never written since reset gives zero terms
  logic [SYMBOL_W-1:0] last_symbol_r;
  logic last_valid_r;
  logic new_symbol;

  assign new_symbol = sample_valid_r && (!last_valid_r || commit_r || sample_symbol_r != last_symbol_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r  <= 1'b0;
      last_symbol_r <= '0;
    end else if (sample_valid_r) begin
      last_valid_r  <= 1'b1;
      last_symbol_r <= sample_symbol_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else if (new_symbol && sample_symbol_r[1:0] == 2'd0) begin
      slot_valid_r[sample_symbol_r[3:2]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_symbol && sample_symbol_r[1:0] == 2'd0) begin
      slot_r[sample_symbol_r[3:2]] <= '{
          delay_change: commit_r ? '0 : delay_r - delay0_r,
          rate: rate_r,
          updates: commit_r ? '0 : updates_r
      };
    end
  end

  // SHARED MULTIPLIER
  logic mul_start;
  logic [63:0] mul_value;
  logic [15:0] mul_factor;
  logic mul_done;
  logic [79:0] mul_product;

  cup_profile_smul #(
      .LIMBS(4)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mul_start),
      .i_value  (mul_value),
      .i_factor (mul_factor),
      .o_done   (mul_done),
      .o_product(mul_product)
  );

  // TABLE
  logic [TABLE_DEPTH-1:0][WEIGHT_W-1:0] weight_r;
  logic [TABLE_DEPTH-1:0] group_r;
  logic signed [TABLE_DEPTH-1:0][31:0] change_r;
  logic signed [TABLE_DEPTH-1:0][31:0] correction_r;
  logic [TABLE_DEPTH-1:0][UPDATE_W-1:0] updates_table_r;
  logic [INDEX_W:0] count_r;
  logic [TOTALS-1:0][TOTAL_LOW_W:0] total_low_r;
  logic [TOTALS-1:0][TOTAL_W-TOTAL_LOW_W-1:0] total_high_r;
  logic total_carry_r;
  logic [WEIGHT_W-TOTAL_LOW_W-1:0] weight_high_r;
  logic store_group_r;
  logic signed [31:0] pending_change_r;
  logic signed [31:0] pending_r;
  logic [UPDATE_W-1:0] pending_updates_r;

  // SEQUENCE
  // The delay terms enter the products as offset binary (u + 2^31), so every
  // term is positive. The quotient of two sums then carries the same
  // offset, which the divider's user removes by inverting its sign bit.
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_TAKE,
    ST_TAKE_SUM,
    ST_SHIFT,
    ST_ENTRY,
    ST_PRODUCT,
    ST_LOW,
    ST_HIGH,
    ST_READY
  } state_e;

  state_e state_r;
  logic take_pending_r;
  snapshot_t take_r;
  logic close_pending_r;
  logic [INDEX_W:0] index_r;
  logic [GROUPS-1:0][SHIFT_W-1:0] shift_r;
  logic [SHIFT_W-1:0] ratio_shift_r;
  term_e term_r;
  logic entry_group_r;
  logic [15:0] cut_weight_r;
  logic [31:0] change_code_r;
  logic [31:0] correction_code_r;
  logic [UPDATE_W-1:0] entry_updates_r;
  logic [TOTALS-1:0][TOTAL_W-1:0] total;
  logic [GROUPS-1:0][TERMS-1:0][31:0] sum_low_r;
  logic [GROUPS-1:0][TERMS-1:0][31:0] sum_high_r;
  logic [47:0] term_value_r;
  logic [31:0] old_low_r;  // the sum that the term goes to, taken ahead of the add
  logic [31:0] old_high_r;
  logic [32:0] new_low_r;
  logic [GROUPS-1:0][30:0] sum_w_r;
  logic [30:0] late_weight_r;
  logic [30:0] frame_weight_r;
  logic [31:0] take_product;
  logic [31:0] rate_term_r;  // -r(s) n(s), Q16.16
  logic signed [31:0] rate_magnitude;
  logic [INDEX_W-1:0] entry;
  logic mul_busy_r;

  function automatic logic [SHIFT_W-1:0] cut_shift(logic [TOTAL_W-1:0] value, int unsigned cut);
    logic [SHIFT_W-1:0] amount;
    amount = '0;
    for (int bit_index = 0; bit_index < TOTAL_W; bit_index++) begin
      if (value[bit_index] && bit_index >= cut) begin
        amount = SHIFT_W'(bit_index - cut + 1);
      end
    end
    return amount;
  endfunction

  for (genvar index = 0; index < TOTALS; index++) begin : g_total
    assign total[index] = {total_high_r[index], total_low_r[index][TOTAL_LOW_W-1:0]};
  end

  assign entry = index_r[INDEX_W-1:0];
  assign rate_magnitude = (take_r.rate < 0) ? -take_r.rate : take_r.rate;
  assign take_product = 32'(mul_product >> 8);

  always_comb begin
    mul_start  = 1'b0;
    mul_value  = 64'(rate_magnitude);
    mul_factor = 16'(take_r.updates);
    if (state_r == ST_IDLE && take_pending_r) begin
      mul_start = 1'b1;
    end
    if (state_r == ST_PRODUCT && !mul_done && !mul_busy_r) begin
      mul_start  = 1'b1;
      mul_factor = cut_weight_r;
      case (term_r)
        TERM_U:  mul_value = 64'(change_code_r);
        TERM_C:  mul_value = 64'(correction_code_r);
        default: mul_value = 64'(entry_updates_r);
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_busy_r <= 1'b0;
    end else if (mul_start) begin
      mul_busy_r <= 1'b1;
    end else if (mul_done) begin
      mul_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      take_pending_r <= 1'b0;
      index_r <= '0;
      entry_group_r <= 1'b0;
      term_r <= TERM_U;
    end else begin
      if (i_take) begin
        take_pending_r <= 1'b1;
        take_r <= slot_valid_r[i_take_symbol[3:2]] ? slot_r[i_take_symbol[3:2]] : '0;
      end
      case (state_r)
        ST_IDLE: begin
          if (take_pending_r) begin
            take_pending_r <= i_take;
            state_r <= ST_TAKE;
          end else if (close_pending_r && !i_store && !total_carry_r && !i_clear) begin
            for (int group = 0; group < GROUPS; group++) begin
              shift_r[group] <= cut_shift(total[group], WEIGHT_CUT);
            end
            ratio_shift_r <= cut_shift(total[FRAME_TOTAL], RATIO_CUT);
            index_r <= '0;
            sum_low_r <= '0;
            sum_high_r <= '0;
            sum_w_r <= '0;
            state_r <= ST_SHIFT;
          end
        end
        ST_TAKE: begin
          if (mul_done) begin
            pending_change_r <= take_r.delay_change;
            pending_updates_r <= take_r.updates;
            rate_term_r <= (take_r.rate < 0) ? take_product : -take_product;
            state_r <= ST_TAKE_SUM;
          end
        end
        ST_TAKE_SUM: begin
          pending_r <= pending_change_r + $signed(rate_term_r);
          state_r   <= ST_IDLE;
        end
        ST_SHIFT: begin
          late_weight_r  <= 31'(total[1] >> ratio_shift_r);
          frame_weight_r <= 31'(total[FRAME_TOTAL] >> ratio_shift_r);
          if (index_r < count_r) begin
            entry_group_r <= group_r[entry];
            cut_weight_r <= 16'(weight_r[entry] >> shift_r[group_r[entry]]);
            change_code_r <= {~change_r[entry][31], change_r[entry][30:0]};
            correction_code_r <= {~correction_r[entry][31], correction_r[entry][30:0]};
            entry_updates_r <= updates_table_r[entry];
            term_r <= TERM_U;
            state_r <= ST_ENTRY;
          end else begin
            state_r <= ST_READY;
          end
        end
        ST_ENTRY: begin
          sum_w_r[entry_group_r] <= sum_w_r[entry_group_r] + 31'(cut_weight_r);
          state_r <= ST_PRODUCT;
        end
        ST_PRODUCT: begin
          case (term_r)
            TERM_U: begin
              old_low_r  <= sum_low_r[entry_group_r][TERM_U];
              old_high_r <= sum_high_r[entry_group_r][TERM_U];
            end
            TERM_C: begin
              old_low_r  <= sum_low_r[entry_group_r][TERM_C];
              old_high_r <= sum_high_r[entry_group_r][TERM_C];
            end
            default: begin
              old_low_r  <= sum_low_r[entry_group_r][TERM_N];
              old_high_r <= sum_high_r[entry_group_r][TERM_N];
            end
          endcase
          if (mul_done) begin
            term_value_r <= 48'(mul_product);
            state_r <= ST_LOW;
          end
        end
        ST_LOW: begin
          new_low_r <= {1'b0, old_low_r} + {1'b0, term_value_r[31:0]};
          state_r   <= ST_HIGH;
        end
        ST_HIGH: begin
          sum_low_r[entry_group_r][term_r] <= new_low_r[31:0];
          sum_high_r[entry_group_r][term_r] <= old_high_r + 32'(term_value_r[47:32]) + 32'(new_low_r[32]);
          if (term_r == TERM_N) begin
            index_r <= index_r + 1'b1;
            state_r <= ST_SHIFT;
          end else begin
            term_r  <= (term_r == TERM_U) ? TERM_C : TERM_N;
            state_r <= ST_PRODUCT;
          end
        end
        ST_READY: begin
        end
        default: state_r <= ST_IDLE;
      endcase
      if (i_clear && state_r != ST_TAKE && state_r != ST_TAKE_SUM) begin
        state_r <= ST_IDLE;
      end
    end
  end

  // Table and totals, cleared at the end of a frame and on invalidation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      close_pending_r <= 1'b0;
      count_r <= '0;
      total_low_r <= '0;
      total_high_r <= '0;
      total_carry_r <= 1'b0;
      store_group_r <= 1'b0;
    end else begin
      total_carry_r <= 1'b0;
      if (i_close) begin
        close_pending_r <= 1'b1;
      end else if (state_r == ST_IDLE && !take_pending_r && !i_store && !total_carry_r) begin
        close_pending_r <= 1'b0;
      end
      if (i_store && count_r != (INDEX_W + 1)'(TABLE_DEPTH)) begin
        weight_r[count_r[INDEX_W-1:0]] <= i_weight;
        group_r[count_r[INDEX_W-1:0]] <= i_store_group;
        change_r[count_r[INDEX_W-1:0]] <= pending_change_r;
        correction_r[count_r[INDEX_W-1:0]] <= pending_r;
        updates_table_r[count_r[INDEX_W-1:0]] <= pending_updates_r;
        count_r <= count_r + 1'b1;
        for (int index = 0; index < TOTALS; index++) begin
          if (index == FRAME_TOTAL || index == int'(i_store_group)) begin
            total_low_r[index] <= {1'b0, total_low_r[index][TOTAL_LOW_W-1:0]} +
                (TOTAL_LOW_W + 1)'(i_weight[TOTAL_LOW_W-1:0]);
          end
        end
        weight_high_r <= i_weight[WEIGHT_W-1:TOTAL_LOW_W];
        store_group_r <= i_store_group;
        total_carry_r <= 1'b1;
      end
      if (total_carry_r) begin
        for (int index = 0; index < TOTALS; index++) begin
          if (index == FRAME_TOTAL || index == int'(store_group_r)) begin
            total_high_r[index] <= total_high_r[index] + (TOTAL_W - TOTAL_LOW_W)'(weight_high_r) +
                (TOTAL_W - TOTAL_LOW_W)'(total_low_r[index][TOTAL_LOW_W]);
            total_low_r[index][TOTAL_LOW_W] <= 1'b0;
          end
        end
      end
    end
  end

  // RESULTS
  assign o_ready = state_r == ST_READY;
  assign o_late_weight = late_weight_r;
  assign o_frame_weight = frame_weight_r;

  for (genvar group = 0; group < GROUPS; group++) begin : g_sums
    assign o_sum_w[group] = sum_w_r[group];
    assign o_sum_u[group] = {sum_high_r[group][TERM_U], sum_low_r[group][TERM_U]};
    assign o_sum_c[group] = {sum_high_r[group][TERM_C], sum_low_r[group][TERM_C]};
    assign o_sum_n[group] = sum_low_r[group][TERM_N];
  end

  // Only the delay of the corrections and the symbol of the samples are used
  logic unused_inputs;

  assign unused_inputs = ^{i_loop.fcw, i_txs.data, i_txs.disc, i_txs.sample, i_txs.tag.frame,
      i_txs.tag.frame_gen, i_loop.delay[63:56], i_loop.delay[23:0], i_take_symbol[6:4], i_take_symbol[1:0],
      sum_high_r[0][TERM_N], sum_high_r[1][TERM_N]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_table_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_store |-> count_r < (INDEX_W + 1)'(TABLE_DEPTH));
  a_take_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !take_pending_r);
  a_store_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_store |-> state_r != ST_TAKE && state_r != ST_TAKE_SUM);
  a_cut_weights :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_READY |-> o_sum_w[0] < 31'h10000 && o_sum_w[1] < 31'h10000);
  a_updates_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_READY |-> sum_high_r[0][TERM_N] == '0 && sum_high_r[1][TERM_N] == '0);
`endif

endmodule
