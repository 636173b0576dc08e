// Distinct-user counter cover points

module gtw_du_user_hash_cover
  import gtw_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_push,
  input logic [EXCLUDE_W-1:0] i_exclude
);

  c_du_no_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_push && i_exclude[EXCLUDE_NO_USER]);

  c_du_campaign_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_push && i_exclude[EXCLUDE_CAMPAIGN]);

  c_du_filtered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_push && i_exclude[EXCLUDE_FILTERED]);

endmodule

module gtw_du_register_bank_cover #(
  parameter int unsigned ADDR_W = 13
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_upd_valid,
  input logic              i_upd_parity,
  input logic [ADDR_W-1:0] i_upd_address,
  input logic              i_walk_rd_en,
  input logic              i_walk_parity
);

  localparam int unsigned SPACINGS = 4;

  logic [SPACINGS-1:0]             valid_r;
  logic [SPACINGS-1:0]             parity_r;
  logic [SPACINGS-1:0][ADDR_W-1:0] address_r;
  logic [SPACINGS-1:0]             same_word;

  // Keep the words of the last four updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SPACINGS-2:0], i_upd_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    parity_r <= {parity_r[SPACINGS-2:0], i_upd_parity};
    address_r[0] <= i_upd_address;
    for (int unsigned k = 1; k < SPACINGS; k++) begin
      address_r[k] <= address_r[k-1];
    end
  end

  // Match the new update against each of them
  always_comb begin
    for (int unsigned k = 0; k < SPACINGS; k++) begin
      same_word[k] = i_upd_valid && valid_r[k] && (parity_r[k] == i_upd_parity)
          && (address_r[k] == i_upd_address);
    end
  end

  c_du_word_spacing_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_word[0]);

  c_du_word_spacing_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_word[1]);

  c_du_word_spacing_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_word[2]);

  c_du_word_spacing_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_word[3]);

  c_du_walk_beside_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_rd_en && i_upd_valid && (i_walk_parity != i_upd_parity));

endmodule

module gtw_du_estimator_cover
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter int unsigned INDEX_BITS = DU_INDEX_BITS_DEF,
  parameter int unsigned SLOTS = 9
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_start,
  input logic             i_scan,
  input logic             i_walk_needed,
  input logic             i_lag_wait,
  input logic [SLOTS-1:0] i_slot_free,
  input logic [OUT_W-1:0] i_tdata,
  input logic             i_tvalid,
  input logic             i_tready
);

  localparam int unsigned REGS = 2 ** INDEX_BITS;
  localparam int unsigned BEATS = (REGS + DU_EXPORT_REGS - 1) / DU_EXPORT_REGS;
  localparam int unsigned LC_LIMIT = 5 * REGS / 2;

  du_result_t     result;
  du_export_t     beat_record;
  du_window_end_t end_record;
  logic           beat;
  logic           result_beat;

  assign result = du_result_t'(i_tdata);
  assign beat_record = du_export_t'(i_tdata);
  assign end_record = du_window_end_t'(i_tdata);
  assign beat = i_tvalid && i_tready;
  assign result_beat = beat && (result.kind == DU_KIND_RESULT);

  c_du_empty_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_scan && !i_walk_needed);

  c_du_skip_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    beat && (end_record.kind == DU_KIND_WINDOW_END) && end_record.flags[DU_FLAG_SKIP]);

  c_du_export_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tvalid && !i_tready && (beat_record.kind == DU_KIND_EXPORT) && (beat_record.beat != '0)
    && (32'(beat_record.beat) != BEATS - 1));

  c_du_result_lag_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lag_wait);

  c_du_slots_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_free == '0);

  c_du_linear_counting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    result_beat && result.flags[DU_FLAG_LINEAR]);

  c_du_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    result_beat && result.flags[DU_FLAG_SATURATED]);

  // V = 0 rules out linear counting, so the estimate is E or its saturated value
  c_du_no_zero_register :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    result_beat && (result.v == '0) && (result.estimate > LC_LIMIT));

endmodule

module gtw_du_regs_cover (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_refused_type_sel
);

  c_du_refuse_type_sel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused_type_sel);

endmodule

module gtw_du_top_cover
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input logic                                  i_freeze,
  input logic                                  i_cur_parity,
  input logic    [WINDOW_W-1:0]                i_cur_index,
  input logic    [          1:0][         1:0] i_table_state,
  input logic                                  i_close_cause,
  input logic    [NUM_LANES-1:0]               i_force_req,
  input logic    [NUM_LANES-1:0][WINDOW_W-1:0] i_force_window,
  input logic                                  i_skip_abandon,
  input logic                                  i_init_done,
  input logic                                  i_read_done,
  input logic                                  i_write_done
);

  logic                 flush_running;
  logic                 parity_flushed;
  logic                 parity_walked;
  logic                 force_current;
  logic [NUM_LANES-1:0] next_event;

  // Find an event of the next window in the last stage of each lane. The stage is read by name
  // from the bound scope, since the classifier has no port for it.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_watch
    assign next_event[l] = g_lane[l].u_classifier.s3_event
        && (g_lane[l].u_classifier.s3_class == CLASS_NEXT);
  end

  // Look for a parity in a flush, and check whether it is the one of the next window
  always_comb begin
    flush_running = 1'b0;
    for (int unsigned p = 0; p < 2; p++) begin
      flush_running |= (table_state_e'(i_table_state[p]) inside {TABLE_DRAINING, TABLE_FLUSHING});
    end
    parity_flushed = (table_state_e'(i_table_state[!i_cur_parity])
        inside {TABLE_DRAINING, TABLE_FLUSHING});
    parity_walked = table_state_e'(i_table_state[!i_cur_parity]) == TABLE_FLUSHING;
  end

  // Match a force request against the current window
  always_comb begin
    force_current = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      force_current |= i_force_req[l] && (i_force_window[l] == i_cur_index);
    end
  end

  c_du_skip_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_skip_abandon);

  c_du_close_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_close_cause && flush_running);

  c_du_force_in_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) force_current && parity_walked);

  c_du_next_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (next_event != '0) && !i_freeze && parity_flushed);

  c_du_access_in_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_init_done && (i_read_done || i_write_done));

endmodule

bind gtw_du_user_hash gtw_du_user_hash_cover u_cover (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_push   (o_rec_push),
  .i_exclude(o_rec_exclude)
);

bind gtw_du_register_bank gtw_du_register_bank_cover #(
  .ADDR_W(ADDR_W)
) u_cover (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_upd_valid  (i_upd_valid),
  .i_upd_parity (s0_location.parity),
  .i_upd_address(s0_location.address),
  .i_walk_rd_en (i_walk_rd_en),
  .i_walk_parity(i_walk_parity)
);

bind gtw_du_estimator gtw_du_estimator_cover #(
  .INDEX_BITS(INDEX_BITS),
  .SLOTS     (SLOTS)
) u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_start       (start),
  .i_scan        (i_scan),
  .i_walk_needed (walk_needed),
  .i_lag_wait    (head_done && export_r && (x_campaign_r < x_limit)),
  .i_slot_free   (slot_is_free),
  .i_tdata       (o_tdata),
  .i_tvalid      (o_tvalid),
  .i_tready      (i_tready)
);

bind gtw_du_regs gtw_du_regs_cover u_cover (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_refused_type_sel(enable_refused && write_exec && ctrl_target
                      && (refuse_reason == DU_REFUSE_TYPE_SEL))
);

bind gtw_du_top gtw_du_top_cover #(
  .NUM_LANES(NUM_LANES)
) u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_freeze      (freeze),
  .i_cur_parity  (bounds.cur_index[0]),
  .i_cur_index   (bounds.cur_index),
  .i_table_state (table_state),
  .i_close_cause (u_window_ctrl.close_cause),
  .i_force_req   (u_window_ctrl.i_force_req),
  .i_force_window(u_window_ctrl.i_force_window),
  .i_skip_abandon(u_window_ctrl.skip_abandon),
  .i_init_done   (init_done),
  .i_read_done   (o_s_axil_rvalid && i_s_axil_rready),
  .i_write_done  (o_s_axil_bvalid && i_s_axil_bready)
);
