// Lane record classifier

module gtw_lane_classifier
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned NUM_SOURCES = NUM_SOURCES_DEF,
  parameter int unsigned WM_FIFO_DEPTH = WM_FIFO_DEPTH_DEF,
  parameter bit BANK_FROM_KEY = 1'b0,
  parameter int unsigned BANK_KEY_LSB = 0,
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_rec_push,
  input  logic [RECORD_W-1:0]    i_rec_data,
  input  logic                   i_rec_keep_err,
  input  logic [EXCLUDE_W-1:0]   i_rec_exclude,
  output logic                   o_rec_ready,
  input  bounds_t                i_bounds,
  input  logic [1:0]             i_table_open,
  input  logic [NUM_SOURCES-1:0] i_source_enable,
  input  logic                   i_freeze,
  output logic                   o_enq_valid,
  output logic [BANK_BITS-1:0]   o_enq_bank,
  output queue_entry_t           o_enq_entry,
  input  logic [NUM_BANKS-1:0]   i_enq_ready,
  output logic                   o_side_valid,
  output side_entry_t            o_side_entry,
  output logic                   o_wm_valid,
  output logic [SOURCE_W-1:0]    o_wm_source,
  output logic [TIME_W-1:0]      o_wm_time,
  input  logic                   i_wm_pop,
  output logic                   o_force_req,
  output logic [WINDOW_W-1:0]    o_force_window,
  output logic                   o_busy,
  output logic                   o_cnt_events_in,
  output logic                   o_cnt_late,
  output logic                   o_cnt_early,
  output logic                   o_cnt_rej_version,
  output logic                   o_cnt_rej_type,
  output logic                   o_cnt_rej_reserved,
  output logic                   o_cnt_rej_keep,
  output logic                   o_cnt_wm_ignored,
  output logic [EXCLUDE_W-1:0]   o_cnt_excluded
);

  localparam int unsigned SOURCE_IDX_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;
  localparam int unsigned ENABLE_W = 2 ** SOURCE_IDX_W;
  localparam int unsigned WM_W = SOURCE_W + TIME_W;
  localparam int unsigned WM_COUNT_W = $clog2(WM_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    KIND_IMPRESSION,
    KIND_CLICK,
    KIND_WATERMARK
  } lane_kind_e;

  typedef enum logic [2:0] {
    REJECT_NONE,
    REJECT_KEEP,
    REJECT_VERSION,
    REJECT_TYPE,
    REJECT_RESERVED
  } reject_e;

  typedef struct packed {
    lane_kind_e             kind;
    logic [SOURCE_W-1:0]    source;
    logic [KEY_W-1:0]       key;
    logic [TIME_W-1:0]      time_ms;
    logic [COST_IN_W-1:0]   cost;
  } lane_record_t;

  in_record_t          in_record;
  lane_kind_e          in_kind;
  reject_e             in_reject;
  logic [EXCLUDE_W-1:0] in_exclude;

  logic                s1_valid_r;
  reject_e             s1_reject_r;
  logic [EXCLUDE_W-1:0] s1_exclude_r;
  lane_record_t        s1_record_r;
  logic                s2_valid_r;
  lane_record_t        s2_record_r;
  logic [HASH_W-1:0]   s2_hash_r;
  logic                s3_valid_r;
  lane_record_t        s3_record_r;
  logic [HASH_W-1:0]   s3_hash_r;

  logic [ENABLE_W-1:0] source_enable_wide;
  logic                s1_source_ok;
  logic                s1_wm_ignored;
  logic                s1_drop;
  logic                s1_free;
  logic                s2_free;
  logic                s3_free;

  // Only the bank and bucket fields of the final hash are used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HASH_W-1:0]   s3_hash;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BANK_BITS-1:0] s3_bank;
  window_class_e       s3_class;
  logic                s3_event;
  logic                s3_watermark;
  logic                cur_parity;
  logic                enq_parity;
  logic                enq_fire;
  logic                side_push;
  logic                wm_push;
  logic                s3_go;

  logic                wm_full;
  logic                wm_empty;
  logic [WM_W-1:0]     wm_head;
  logic [WM_COUNT_W-1:0] wm_count;

  // Check the record on its way into stage 1 and keep only the verdict, to avoid storing the
  // reserved bytes. The drop and its counter pulse still happen in stage 1.
  always_comb begin
    in_record = in_record_t'(i_rec_data);

    if (in_record.rec_type == REC_TYPE_CLICK) begin
      in_kind = KIND_CLICK;
    end else if (in_record.rec_type == REC_TYPE_WATERMARK) begin
      in_kind = KIND_WATERMARK;
    end else begin
      in_kind = KIND_IMPRESSION;
    end

    if (i_rec_keep_err) begin
      in_reject = REJECT_KEEP;
    end else if (!record_version_ok(in_record)) begin
      in_reject = REJECT_VERSION;
    end else if ((in_record.rec_type != REC_TYPE_IMPRESSION) &&
                 (in_record.rec_type != REC_TYPE_CLICK) &&
                 (in_record.rec_type != REC_TYPE_WATERMARK)) begin
      in_reject = REJECT_TYPE;
    end else if (!record_reserved_ok(in_record)) begin
      in_reject = REJECT_RESERVED;
    end else begin
      in_reject = REJECT_NONE;
    end

    // Exclude only valid events. A reject keeps its own reason and a watermark is never excluded.
    in_exclude = ((in_reject == REJECT_NONE) && (in_kind != KIND_WATERMARK)) ? i_rec_exclude : '0;
  end

  // Drop rejects, exclusions and ignored watermarks at stage 1
  always_comb begin
    source_enable_wide = '0;
    source_enable_wide[NUM_SOURCES-1:0] = i_source_enable;
    s1_source_ok = (32'(s1_record_r.source) < NUM_SOURCES) &&
                   source_enable_wide[s1_record_r.source[SOURCE_IDX_W-1:0]];
    s1_wm_ignored = (s1_reject_r == REJECT_NONE) && (s1_record_r.kind == KIND_WATERMARK) &&
                    !s1_source_ok;
    s1_drop = (s1_reject_r != REJECT_NONE) || (s1_exclude_r != '0) || s1_wm_ignored;
  end

  // Classify against the live boundaries in the last stage
  always_comb begin
    s3_hash = hash_step2(s3_hash_r);
    if (NUM_BANKS == 1) begin
      s3_bank = '0;
    end else if (BANK_FROM_KEY) begin
      s3_bank = s3_record_r.key[BANK_KEY_LSB+:BANK_BITS];
    end else begin
      s3_bank = s3_hash[BANK_BITS-1:0];
    end

    if (s3_record_r.time_ms < i_bounds.cur_start) begin
      s3_class = CLASS_LATE;
    end else if (s3_record_r.time_ms >= i_bounds.far_end) begin
      s3_class = CLASS_EARLY;
    end else if (s3_record_r.time_ms >= i_bounds.next_end) begin
      s3_class = CLASS_FUTURE;
    end else if (s3_record_r.time_ms >= i_bounds.next_start) begin
      s3_class = CLASS_NEXT;
    end else begin
      s3_class = CLASS_CURRENT;
    end

    s3_watermark = s3_valid_r && (s3_record_r.kind == KIND_WATERMARK);
    s3_event = s3_valid_r && (s3_record_r.kind != KIND_WATERMARK);
    cur_parity = i_bounds.cur_index[0];
    enq_parity = (s3_class == CLASS_NEXT) ? !cur_parity : cur_parity;
  end

  // Decide whether the last stage empties this cycle
  always_comb begin
    o_enq_valid = s3_event && !i_freeze &&
                  ((s3_class == CLASS_CURRENT) ||
                   ((s3_class == CLASS_NEXT) && i_table_open[!cur_parity]));
    enq_fire = o_enq_valid && i_enq_ready[s3_bank];
    side_push = s3_event && !i_freeze &&
                ((s3_class == CLASS_LATE) || (s3_class == CLASS_EARLY));
    wm_push = s3_watermark && !wm_full;
    s3_go = enq_fire || side_push || wm_push;
  end

  // Ripple the stall back to the port
  assign s3_free = !s3_valid_r || s3_go;
  assign s2_free = !s2_valid_r || s3_free;
  assign s1_free = !s1_valid_r || s1_drop || s2_free;
  assign o_rec_ready = s1_free;

  // Advance valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      if (s1_free) begin
        s1_valid_r <= i_rec_push;
      end
      if (s2_free) begin
        s2_valid_r <= s1_valid_r && !s1_drop;
      end
      if (s3_free) begin
        s3_valid_r <= s2_valid_r;
      end
    end
  end

  // Load payloads and mix the key one hash step per stage
  always_ff @(posedge i_clk) begin
    if (s1_free && i_rec_push) begin
      s1_reject_r <= in_reject;
      s1_exclude_r <= in_exclude;
      s1_record_r.kind <= in_kind;
      s1_record_r.source <= in_record.source;
      s1_record_r.key <= in_record.ad_id;
      s1_record_r.time_ms <= in_record.time_ms;
      s1_record_r.cost <= in_record.cost;
    end
    if (s2_free && s1_valid_r) begin
      s2_record_r <= s1_record_r;
      s2_hash_r <= hash_step0(s1_record_r.key);
    end
    if (s3_free && s2_valid_r) begin
      s3_record_r <= s2_record_r;
      s3_hash_r <= hash_step1(s2_hash_r);
    end
  end

  // Build the queue entry
  always_comb begin
    o_enq_bank = s3_bank;
    o_enq_entry.key = s3_record_r.key;
    o_enq_entry.parity = enq_parity;
    o_enq_entry.bucket1 = s3_hash[HASH_BUCKET1_LSB+:BUCKET_FIELD_W];
    o_enq_entry.bucket0 = s3_hash[HASH_BUCKET0_LSB+:BUCKET_FIELD_W];
    o_enq_entry.impressions = 2'(s3_record_r.kind == KIND_IMPRESSION);
    o_enq_entry.clicks = 2'(s3_record_r.kind == KIND_CLICK);
    o_enq_entry.cost = (COST_IN_W + 1)'(s3_record_r.cost);
  end

  // Build the side entry
  always_comb begin
    o_side_valid = side_push;
    o_side_entry.kind = (s3_class == CLASS_LATE) ? SIDE_LATE : SIDE_EARLY;
    o_side_entry.source = s3_record_r.source;
    o_side_entry.key = s3_record_r.key;
    o_side_entry.impressions = UPD_EVENTS_W'(s3_record_r.kind == KIND_IMPRESSION);
    o_side_entry.clicks = UPD_EVENTS_W'(s3_record_r.kind == KIND_CLICK);
    o_side_entry.cost = UPD_COST_W'(s3_record_r.cost);
    o_side_entry.stamp = s3_record_r.time_ms;
  end

  // Hold a future event and ask for the current window to close
  assign o_force_req = s3_event && (s3_class == CLASS_FUTURE);
  assign o_force_window = i_bounds.cur_index;

  // Queue watermarks for the tracker
  gtw_fifo #(
    .WIDTH(WM_W),
    .DEPTH(WM_FIFO_DEPTH)
  ) u_wm_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (wm_push),
    .i_data ({s3_record_r.source, s3_record_r.time_ms}),
    .i_pop  (i_wm_pop),
    .o_data (wm_head),
    .o_empty(wm_empty),
    .o_full (wm_full),
    .o_count(wm_count)
  );

  assign o_wm_valid = !wm_empty;
  assign {o_wm_source, o_wm_time} = wm_head;

  // Status and counter pulses
  assign o_busy = s1_valid_r || s2_valid_r || s3_valid_r;
  assign o_cnt_events_in = enq_fire || side_push;
  assign o_cnt_late = side_push && (s3_class == CLASS_LATE);
  assign o_cnt_early = side_push && (s3_class == CLASS_EARLY);
  assign o_cnt_rej_keep = s1_valid_r && (s1_reject_r == REJECT_KEEP);
  assign o_cnt_rej_version = s1_valid_r && (s1_reject_r == REJECT_VERSION);
  assign o_cnt_rej_type = s1_valid_r && (s1_reject_r == REJECT_TYPE);
  assign o_cnt_rej_reserved = s1_valid_r && (s1_reject_r == REJECT_RESERVED);
  assign o_cnt_wm_ignored = s1_valid_r && s1_wm_ignored;
  assign o_cnt_excluded = s1_valid_r ? s1_exclude_r : '0;

`ifndef SYNTHESIS
  initial begin
    a_banks_pow2 :
    assert ((NUM_BANKS & (NUM_BANKS - 1)) == 0)
    else $error("NUM_BANKS must be a power of two");
    a_bank_key_range :
    assert (!BANK_FROM_KEY || (BANK_KEY_LSB + BANK_BITS <= KEY_W))
    else $error("BANK_KEY_LSB leaves the bank field outside the key");
  end

  a_push_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_push |-> o_rec_ready);
  a_wm_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wm_push |-> !wm_full);
  a_wm_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wm_count) <= WM_FIFO_DEPTH);
  a_wm_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wm_pop |-> o_wm_valid);
  a_one_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {enq_fire, side_push, wm_push}
  ));
  a_freeze_holds_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_freeze |-> !o_enq_valid && !o_side_valid && !o_cnt_events_in);

  localparam logic [EXCLUDE_W-1:0] EXCLUDE_KNOWN = (EXCLUDE_W'(1) << EXCLUDE_NO_USER) |
      (EXCLUDE_W'(1) << EXCLUDE_CAMPAIGN) | (EXCLUDE_W'(1) << EXCLUDE_FILTERED);

  a_exclude_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_push |-> $onehot0(i_rec_exclude) && ((i_rec_exclude & ~EXCLUDE_KNOWN) == '0));

  a_one_reject :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_cnt_rej_keep, o_cnt_rej_version, o_cnt_rej_type, o_cnt_rej_reserved, o_cnt_wm_ignored,
       |o_cnt_excluded}
  ));
  a_reject_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_drop && !i_rec_push |=> !s1_valid_r);
  a_enq_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_enq_valid |-> s3_event &&
                    ((s3_class == CLASS_CURRENT) ||
                     ((s3_class == CLASS_NEXT) && i_table_open[o_enq_entry.parity])));
  a_future_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_force_req |-> !s3_go);
  a_hash_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> (s3_hash == key_hash(s3_record_r.key)));
`endif

endmodule
