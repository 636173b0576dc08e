// Lane classifier unit test

module tb_lane_classifier_env
  import gtw_pkg::*;
#(
  parameter string NAME = "full",
  parameter int unsigned SEED = 1,
  parameter int unsigned NUM_BANKS = 4,
  parameter int unsigned NUM_SOURCES = 64,
  parameter int unsigned WM_FIFO_DEPTH = 12,
  parameter bit BANK_FROM_KEY = 1'b0,
  parameter int unsigned BANK_KEY_LSB = 0,
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1
) (
  input  logic        clk,
  output bit          done,
  output int unsigned errors
);

  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam logic [TIME_W-1:0] TIME_MAX = '1;

  typedef enum int {
    OUT_NONE,
    OUT_REJ_KEEP,
    OUT_REJ_VERSION,
    OUT_REJ_TYPE,
    OUT_REJ_RESERVED,
    OUT_WM_IGNORED,
    OUT_EXCLUDED,
    OUT_WM_PUSH,
    OUT_ENQ,
    OUT_SIDE,
    OUT_KINDS
  } outcome_e;

  // One record as the testbench sees it
  typedef struct {
    bit                  valid;
    bit                  keep_err;
    logic [7:0]          version;
    logic [7:0]          rec_type;
    logic [SOURCE_W-1:0] source;
    logic [KEY_W-1:0]    ad_id;
    logic [TIME_W-1:0]   time_ms;
    logic [15:0]         reserved0;
    logic [COST_IN_W-1:0] cost;
    logic [95:0]         reserved1;
    logic [EXCLUDE_W-1:0] exclude;
    bounds_t             bounds_seen;
    bit                  waited_closed;
    bit                  was_future;
  } model_rec_t;

  typedef struct packed {
    logic [SOURCE_W-1:0] source;
    logic [TIME_W-1:0]   time_ms;
  } model_wm_t;

  logic                   rst_n;
  logic                   rec_push;
  logic [RECORD_W-1:0]    rec_data;
  logic                   rec_keep_err;
  logic [EXCLUDE_W-1:0]   rec_exclude;
  logic                   rec_ready;
  bounds_t                bounds;
  logic [1:0]             table_open;
  logic [NUM_SOURCES-1:0] source_enable;
  logic                   freeze;
  logic                   enq_valid;
  logic [BANK_BITS-1:0]   enq_bank;
  queue_entry_t           enq_entry;
  logic [NUM_BANKS-1:0]   enq_ready;
  logic                   side_valid;
  side_entry_t            side_entry;
  logic                   wm_valid;
  logic [SOURCE_W-1:0]    wm_source;
  logic [TIME_W-1:0]      wm_time;
  logic                   wm_pop;
  logic                   force_req;
  logic [WINDOW_W-1:0]    force_window;
  logic                   busy;
  logic                   cnt_events_in;
  logic                   cnt_late;
  logic                   cnt_early;
  logic                   cnt_rej_version;
  logic                   cnt_rej_type;
  logic                   cnt_rej_reserved;
  logic                   cnt_rej_keep;
  logic                   cnt_wm_ignored;
  logic [EXCLUDE_W-1:0]   cnt_excluded;

  gtw_lane_classifier #(
    .NUM_BANKS    (NUM_BANKS),
    .NUM_SOURCES  (NUM_SOURCES),
    .WM_FIFO_DEPTH(WM_FIFO_DEPTH),
    .BANK_FROM_KEY(BANK_FROM_KEY),
    .BANK_KEY_LSB (BANK_KEY_LSB)
  ) u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_rec_push        (rec_push),
    .i_rec_data        (rec_data),
    .i_rec_keep_err    (rec_keep_err),
    .i_rec_exclude     (rec_exclude),
    .o_rec_ready       (rec_ready),
    .i_bounds          (bounds),
    .i_table_open      (table_open),
    .i_source_enable   (source_enable),
    .i_freeze          (freeze),
    .o_enq_valid       (enq_valid),
    .o_enq_bank        (enq_bank),
    .o_enq_entry       (enq_entry),
    .i_enq_ready       (enq_ready),
    .o_side_valid      (side_valid),
    .o_side_entry      (side_entry),
    .o_wm_valid        (wm_valid),
    .o_wm_source       (wm_source),
    .o_wm_time         (wm_time),
    .i_wm_pop          (wm_pop),
    .o_force_req       (force_req),
    .o_force_window    (force_window),
    .o_busy            (busy),
    .o_cnt_events_in   (cnt_events_in),
    .o_cnt_late        (cnt_late),
    .o_cnt_early       (cnt_early),
    .o_cnt_rej_version (cnt_rej_version),
    .o_cnt_rej_type    (cnt_rej_type),
    .o_cnt_rej_reserved(cnt_rej_reserved),
    .o_cnt_rej_keep    (cnt_rej_keep),
    .o_cnt_wm_ignored  (cnt_wm_ignored),
    .o_cnt_excluded    (cnt_excluded)
  );

  // Stimulus knobs, in percent per cycle unless named otherwise
  int unsigned  push_pct;
  int unsigned  enq_ready_pct;
  int unsigned  wm_pop_pct;
  int unsigned  freeze_pct;
  int unsigned  table_flip_pct;
  int unsigned  shift_per_mille;
  int unsigned  force_grant_pct;
  int unsigned  watermark_pct;
  int unsigned  fault_pct;
  int unsigned  boundary_pct;
  int unsigned  version2_pct;
  int unsigned  exclude_pct;
  int unsigned  freeze_left;
  logic [TIME_W-1:0] window_len;

  // Reference pipeline
  model_rec_t   stage[3];
  model_wm_t    wm_model[$];
  int unsigned  cycle;
  int unsigned  pushed;
  int unsigned  outcomes[OUT_KINDS];
  int unsigned  class_seen[5];
  int unsigned  at_boundary;
  int unsigned  below_boundary;
  int unsigned  bounds_moved_while_held;
  int unsigned  next_released;
  int unsigned  future_released;
  int unsigned  dropped_by_reset;
  int unsigned  force_seen;
  int unsigned  freeze_held;
  int unsigned  wm_full_stalls;
  int unsigned  enq_blocked;
  int unsigned  ready_checks;
  int unsigned  first_cycle_pushes;
  int unsigned  resets_under_traffic;
  int unsigned  version2_queued;
  int unsigned  version2_reserved_rejects;
  int unsigned  version1_high_reserved_rejects;
  int unsigned  excluded_seen[EXCLUDE_W][2];
  int unsigned  reject_over_exclusion;
  int unsigned  watermark_with_exclusion;
  int unsigned  key_bank_differs;
  bit           bad_version_seen[256];
  bit           prev_rst_n;
  model_rec_t   directed[$];

  task automatic fail(input string message);
    errors++;
    $error("%s cycle %0d: %s", NAME, cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // Murmur3 fmix32, written out from its definition
  function automatic logic [31:0] fmix32(input logic [31:0] key);
    logic [31:0] h;
    h = key;
    h = h ^ (h >> 16);
    h = h * 32'h85eb_ca6b;
    h = h ^ (h >> 13);
    h = h * 32'hc2b2_ae35;
    h = h ^ (h >> 16);
    return h;
  endfunction

  function automatic window_class_e classify(input logic [TIME_W-1:0] t, input bounds_t b);
    if (t < b.cur_start) return CLASS_LATE;
    if (t < b.next_start) return CLASS_CURRENT;
    if (t < b.next_end) return CLASS_NEXT;
    if (t < b.far_end) return CLASS_FUTURE;
    return CLASS_EARLY;
  endfunction

  // Reserved bytes of each version. Version 2 uses bytes 20-21 and 24-31 of the block, so only
  // bytes 22 and 23 (bits 31:16 of the block) must be zero.
  function automatic bit reserved_clear(input model_rec_t r);
    if (r.reserved0 != 0) return 1'b0;
    if (r.version == 8'h02) return r.reserved1[31:16] == 0;
    return r.reserved1 == 0;
  endfunction

  // Stage 1 verdict in the contract's order
  function automatic outcome_e first_stage_verdict(input model_rec_t r);
    if (r.keep_err) return OUT_REJ_KEEP;
    if (r.version != 8'h01 && r.version != 8'h02) return OUT_REJ_VERSION;
    if (r.rec_type == 0 || r.rec_type > 3) return OUT_REJ_TYPE;
    if (!reserved_clear(r)) return OUT_REJ_RESERVED;
    if (r.rec_type != 3 && r.exclude != 0) return OUT_EXCLUDED;
    if (r.rec_type == 3) begin
      bit enabled;
      enabled = 1'b0;
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        if (32'(r.source) == s) enabled = source_enable[s];
      end
      if (!enabled) return OUT_WM_IGNORED;
    end
    return OUT_NONE;
  endfunction

  function automatic logic [RECORD_W-1:0] pack_record(input model_rec_t r);
    logic [RECORD_W-1:0] bits;
    bits = '0;
    bits[7:0] = r.version;
    bits[15:8] = r.rec_type;
    bits[31:16] = r.source;
    bits[63:32] = r.ad_id;
    bits[111:64] = r.time_ms;
    bits[127:112] = r.reserved0;
    bits[159:128] = r.cost;
    bits[255:160] = r.reserved1;
    return bits;
  endfunction

  function automatic logic [TIME_W-1:0] random_time();
    logic [TIME_W-1:0] t;
    t = {16'($urandom()), $urandom()};
    return t;
  endfunction

  // Pick an event time near a boundary or anywhere around the open windows
  function automatic logic [TIME_W-1:0] pick_time();
    logic [TIME_W-1:0] edges[4];
    logic [TIME_W-1:0] low;
    logic [TIME_W-1:0] span;
    edges[0] = bounds.cur_start;
    edges[1] = bounds.next_start;
    edges[2] = bounds.next_end;
    edges[3] = bounds.far_end;
    if ($urandom_range(99) < boundary_pct) begin
      logic [TIME_W-1:0] edge_time;
      edge_time = edges[$urandom_range(3)];
      if ($urandom_range(1) == 1 && edge_time != 0) begin
        return edge_time - 1;
      end
      return edge_time;
    end
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return TIME_MAX;
      2: return random_time();
      default: begin
        low = (bounds.cur_start > window_len) ? bounds.cur_start - window_len : '0;
        span = bounds.far_end + window_len - low;
        return low + (random_time() % span);
      end
    endcase
  endfunction

  function automatic model_rec_t random_record();
    model_rec_t r;
    int unsigned roll;
    r.valid = 1'b1;
    r.keep_err = 1'b0;
    r.version = ($urandom_range(99) < version2_pct) ? 8'h02 : 8'h01;
    r.rec_type = ($urandom_range(99) < watermark_pct) ? 8'd3 : 8'($urandom_range(1, 2));
    case ($urandom_range(
        3
    ))
      0: r.ad_id = $urandom_range(15);
      1: r.ad_id = 32'(pushed);
      default: r.ad_id = $urandom();
    endcase
    if (r.rec_type == 3) begin
      r.source = ($urandom_range(9) == 0) ? 16'($urandom()) : 16'($urandom_range(NUM_SOURCES - 1));
    end else begin
      r.source = 16'($urandom());
    end
    r.time_ms = pick_time();
    r.cost = ($urandom_range(3) == 0) ? '1 : $urandom();
    r.reserved0 = '0;
    r.reserved1 = (r.version == 8'h02) ? version2_fields() : '0;
    r.exclude = '0;
    if ($urandom_range(99) < exclude_pct) begin
      r.exclude[$urandom_range(EXCLUDE_W - 1)] = 1'b1;
    end
    r.waited_closed = 1'b0;
    r.was_future = 1'b0;
    r.bounds_seen = bounds;
    if ($urandom_range(99) < fault_pct) begin
      // Layer one to three faults so that the reason order is exercised
      repeat ($urandom_range(
          1, 3
      )) begin
        roll = $urandom_range(7);
        case (roll)
          0: r.keep_err = 1'b1;
          1: r.version = ($urandom_range(1) == 1) ? 8'h00 : 8'($urandom_range(3, 255));
          2: r.rec_type = ($urandom_range(1) == 1) ? 8'h00 : 8'($urandom_range(4, 255));
          3: r.reserved0 = 16'h1 << $urandom_range(15);
          4: r.reserved1 = 96'h1 << $urandom_range(95);
          5: r.reserved1[16+$urandom_range(15)] = 1'b1;
          6: r.version = (r.reserved1 != 0) ? 8'h01 : 8'h02;
          default: r.reserved1 = {$urandom(), $urandom(), $urandom()};
        endcase
      end
    end
    return r;
  endfunction

  // Campaign in bits 15:0, zero reserved bytes in 31:16 and the user ID in 95:32
  function automatic logic [95:0] version2_fields();
    logic [95:0] fields;
    fields = '0;
    fields[15:0] = 16'($urandom());
    fields[95:32] = {$urandom(), $urandom()};
    if (fields == 0) fields[32] = 1'b1;
    return fields;
  endfunction

  // A valid event of the given type and version inside the current window
  function automatic model_rec_t current_event(input logic [7:0] rec_type, input logic [7:0] version);
    model_rec_t r;
    r.valid = 1'b1;
    r.keep_err = 1'b0;
    r.version = version;
    r.rec_type = rec_type;
    r.source = 16'($urandom());
    r.ad_id = $urandom();
    r.time_ms = bounds.cur_start + TIME_W'($urandom_range(int'(window_len) - 1));
    r.reserved0 = '0;
    r.cost = $urandom();
    r.reserved1 = (version == 8'h02) ? version2_fields() : '0;
    r.exclude = '0;
    r.bounds_seen = bounds;
    r.waited_closed = 1'b0;
    r.was_future = 1'b0;
    return r;
  endfunction

  // Expected queue entry and side entry for an event
  function automatic queue_entry_t expected_entry(input model_rec_t r, input logic parity);
    queue_entry_t e;
    logic [31:0] h;
    h = fmix32(r.ad_id);
    e.key = r.ad_id;
    e.parity = parity;
    e.bucket0 = h[HASH_BUCKET0_LSB+:BUCKET_FIELD_W];
    e.bucket1 = h[HASH_BUCKET1_LSB+:BUCKET_FIELD_W];
    e.impressions = (r.rec_type == 1) ? 2'd1 : 2'd0;
    e.clicks = (r.rec_type == 2) ? 2'd1 : 2'd0;
    e.cost = {1'b0, r.cost};
    return e;
  endfunction

  function automatic logic [BANK_BITS-1:0] hash_bank(input logic [KEY_W-1:0] key);
    logic [31:0] h;
    h = fmix32(key);
    return (NUM_BANKS > 1) ? BANK_BITS'(h % NUM_BANKS) : '0;
  endfunction

  function automatic logic [BANK_BITS-1:0] expected_bank(input logic [KEY_W-1:0] key);
    if (BANK_FROM_KEY) return (NUM_BANKS > 1) ? BANK_BITS'((key >> BANK_KEY_LSB) % NUM_BANKS) : '0;
    return hash_bank(key);
  endfunction

  // Bucket fields carry no meaning when the bank comes from the key
  function automatic queue_entry_t comparable(input queue_entry_t e);
    queue_entry_t masked;
    masked = e;
    if (BANK_FROM_KEY) begin
      masked.bucket0 = '0;
      masked.bucket1 = '0;
    end
    return masked;
  endfunction

  function automatic side_entry_t expected_side(input model_rec_t r, input window_class_e c);
    side_entry_t s;
    s.kind = (c == CLASS_LATE) ? 2'd1 : 2'd2;
    s.source = r.source;
    s.key = r.ad_id;
    s.impressions = (r.rec_type == 1) ? 4'd1 : 4'd0;
    s.clicks = (r.rec_type == 2) ? 4'd1 : 4'd0;
    s.cost = UPD_COST_W'(r.cost);
    s.stamp = r.time_ms;
    return s;
  endfunction

  // Compare the design with the reference pipeline each cycle, then advance both
  always @(posedge clk) begin
    bit s3_go;
    bit s3_free;
    bit s2_free;
    bit s1_free;
    bit exp_enq_valid;
    bit exp_enq_fire;
    bit exp_side;
    bit exp_force;
    bit exp_wm_push;
    bit s1_drop;
    outcome_e verdict;
    window_class_e c;
    logic parity;
    logic [BANK_BITS-1:0] bank;
    model_rec_t r;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      if (stage[0].valid || stage[1].valid || stage[2].valid) begin
        resets_under_traffic++;
      end
      foreach (stage[i]) dropped_by_reset += stage[i].valid;
      foreach (stage[i]) stage[i].valid = 1'b0;
      wm_model.delete();
    end else begin
      // Last stage
      s3_go = 1'b0;
      exp_enq_valid = 1'b0;
      exp_enq_fire = 1'b0;
      exp_side = 1'b0;
      exp_force = 1'b0;
      exp_wm_push = 1'b0;
      c = CLASS_CURRENT;
      parity = 1'b0;
      bank = '0;
      r = stage[2];
      if (r.valid && r.rec_type == 3) begin
        exp_wm_push = (wm_model.size() < WM_FIFO_DEPTH);
        if (!exp_wm_push) wm_full_stalls++;
        s3_go = exp_wm_push;
      end else if (r.valid) begin
        c = classify(r.time_ms, bounds);
        bank = expected_bank(r.ad_id);
        parity = (c == CLASS_NEXT) ? !bounds.cur_index[0] : bounds.cur_index[0];
        case (c)
          CLASS_LATE, CLASS_EARLY: exp_side = !freeze;
          CLASS_CURRENT: exp_enq_valid = !freeze;
          CLASS_NEXT: exp_enq_valid = !freeze && table_open[parity];
          default: exp_force = 1'b1;
        endcase
        exp_enq_fire = exp_enq_valid && enq_ready[bank];
        s3_go = exp_enq_fire || exp_side;
        if (freeze) freeze_held++;
        if (exp_enq_valid && !exp_enq_fire) enq_blocked++;
        if (c == CLASS_NEXT && !table_open[parity]) stage[2].waited_closed = 1'b1;
        if (c == CLASS_FUTURE) stage[2].was_future = 1'b1;
      end

      if (enq_valid !== exp_enq_valid) begin
        fail($sformatf("enq_valid %b, expected %b (class %s)", enq_valid, exp_enq_valid, c.name()));
      end else if (exp_enq_valid) begin
        if (enq_bank !== bank) fail($sformatf("bank %0d, expected %0d", enq_bank, bank));
        if (comparable(enq_entry) !== comparable(expected_entry(r, parity))) begin
          fail($sformatf("queue entry %h, expected %h", enq_entry, expected_entry(r, parity)));
        end
      end
      if (side_valid !== exp_side) begin
        fail($sformatf("side_valid %b, expected %b", side_valid, exp_side));
      end else if (exp_side && side_entry !== expected_side(r, c)) begin
        fail($sformatf("side entry %h, expected %h", side_entry, expected_side(r, c)));
      end
      if (force_req !== exp_force) begin
        fail($sformatf("force_req %b, expected %b", force_req, exp_force));
      end else if (exp_force) begin
        force_seen++;
        if (force_window !== bounds.cur_index) fail("force request names the wrong window");
      end
      if (wm_valid !== (wm_model.size() != 0)) begin
        fail($sformatf("wm_valid %b with %0d queued", wm_valid, wm_model.size()));
      end else if (wm_valid && {wm_source, wm_time} !== wm_model[0]) begin
        fail($sformatf("watermark FIFO head %h, expected %h", {wm_source, wm_time}, wm_model[0]));
      end
      if (cnt_events_in !== (exp_enq_fire || exp_side)) fail("events_in pulse wrong");
      if (cnt_late !== (exp_side && c == CLASS_LATE)) fail("late pulse wrong");
      if (cnt_early !== (exp_side && c == CLASS_EARLY)) fail("early pulse wrong");

      // Record what left the last stage
      if (s3_go) begin
        if (exp_wm_push) begin
          outcomes[OUT_WM_PUSH]++;
          if (r.exclude != 0) watermark_with_exclusion++;
        end else begin
          outcomes[exp_side?OUT_SIDE : OUT_ENQ]++;
          if (exp_enq_fire && r.version == 8'h02) version2_queued++;
          if (exp_enq_fire && BANK_FROM_KEY && bank != hash_bank(r.ad_id)) key_bank_differs++;
          class_seen[int'(c)]++;
          if (r.time_ms == bounds.cur_start || r.time_ms == bounds.next_start ||
              r.time_ms == bounds.next_end || r.time_ms == bounds.far_end) begin
            at_boundary++;
          end
          if (r.time_ms + 1 == bounds.cur_start || r.time_ms + 1 == bounds.next_start ||
              r.time_ms + 1 == bounds.next_end || r.time_ms + 1 == bounds.far_end) begin
            below_boundary++;
          end
          if (r.bounds_seen != bounds) bounds_moved_while_held++;
          if (c == CLASS_NEXT && r.waited_closed) next_released++;
          if (r.was_future) future_released++;
        end
      end

      // Stall chain and stage 1 verdict
      s3_free = !stage[2].valid || s3_go;
      s2_free = !stage[1].valid || s3_free;
      verdict = stage[0].valid ? first_stage_verdict(stage[0]) : OUT_NONE;
      s1_drop = stage[0].valid && (verdict != OUT_NONE);
      s1_free = !stage[0].valid || s1_drop || s2_free;
      if (rec_ready !== s1_free) fail($sformatf("rec_ready %b, expected %b", rec_ready, s1_free));
      if (cnt_rej_keep !== (verdict == OUT_REJ_KEEP)) fail("keep reject pulse wrong");
      if (cnt_rej_version !== (verdict == OUT_REJ_VERSION)) fail("version reject pulse wrong");
      if (cnt_rej_type !== (verdict == OUT_REJ_TYPE)) fail("type reject pulse wrong");
      if (cnt_rej_reserved !== (verdict == OUT_REJ_RESERVED)) fail("reserved reject pulse wrong");
      if (cnt_wm_ignored !== (verdict == OUT_WM_IGNORED)) fail("ignored watermark pulse wrong");
      if (cnt_excluded !== ((verdict == OUT_EXCLUDED) ? stage[0].exclude : '0)) begin
        fail($sformatf("excluded pulse %b, expected %b", cnt_excluded,
                       (verdict == OUT_EXCLUDED) ? stage[0].exclude : '0));
      end
      if (busy !== (stage[0].valid || stage[1].valid || stage[2].valid)) fail("busy wrong");
      if (s1_drop) begin
        outcomes[verdict]++;
        if (verdict == OUT_REJ_VERSION) bad_version_seen[stage[0].version] = 1'b1;
        if (verdict == OUT_REJ_RESERVED && stage[0].reserved0 == 0) begin
          if (stage[0].version == 8'h02) version2_reserved_rejects++;
          else version1_high_reserved_rejects++;
        end
        if (verdict == OUT_EXCLUDED) begin
          for (int unsigned e = 0; e < EXCLUDE_W; e++) begin
            if (stage[0].exclude[e]) excluded_seen[e][stage[0].rec_type-1]++;
          end
        end
        if (verdict inside {OUT_REJ_KEEP, OUT_REJ_VERSION, OUT_REJ_TYPE, OUT_REJ_RESERVED} &&
            stage[0].exclude != 0) begin
          reject_over_exclusion++;
        end
      end

      // Advance the reference
      if (wm_pop) begin
        if (wm_model.size() == 0) fail("testbench popped an empty watermark FIFO");
        else void'(wm_model.pop_front());
      end
      if (exp_wm_push) wm_model.push_back({r.source, r.time_ms});
      if (s3_free) begin
        stage[2] = stage[1];
        stage[2].bounds_seen = bounds;
      end
      if (s2_free) begin
        stage[1] = stage[0];
        stage[1].valid = stage[0].valid && !s1_drop;
      end
      if (s1_free) begin
        stage[0].valid = 1'b0;
      end
      if (rec_push) begin
        if (!s1_free) begin
          fail("testbench pushed while the lane was not ready");
        end else begin
          model_rec_t pushed_rec;
          pushed_rec.valid = 1'b1;
          pushed_rec.keep_err = rec_keep_err;
          pushed_rec.version = rec_data[7:0];
          pushed_rec.rec_type = rec_data[15:8];
          pushed_rec.source = rec_data[31:16];
          pushed_rec.ad_id = rec_data[63:32];
          pushed_rec.time_ms = rec_data[111:64];
          pushed_rec.reserved0 = rec_data[127:112];
          pushed_rec.cost = rec_data[159:128];
          pushed_rec.reserved1 = rec_data[255:160];
          pushed_rec.exclude = rec_exclude;
          pushed_rec.bounds_seen = bounds;
          pushed_rec.waited_closed = 1'b0;
          pushed_rec.was_future = 1'b0;
          stage[0] = pushed_rec;
          pushed++;
          if (!prev_rst_n) first_cycle_pushes++;
        end
      end
    end
    prev_rst_n = rst_n;
  end

  // Advance the window the way window control would
  task automatic shift_window(input int unsigned steps);
    logic [TIME_W-1:0] advance;
    advance = window_len * steps;
    if (bounds.far_end > TIME_MAX - advance - window_len) begin
      load_bounds(TIME_W'($urandom_range(1000)), window_len);
      return;
    end
    bounds.cur_index = bounds.cur_index + WINDOW_W'(steps);
    bounds.cur_start = bounds.cur_start + advance;
    bounds.next_start = bounds.next_start + advance;
    bounds.next_end = bounds.next_end + advance;
    bounds.far_end = bounds.far_end + advance;
  endtask

  task automatic load_bounds(input logic [TIME_W-1:0] origin, input logic [TIME_W-1:0] length);
    window_len = length;
    bounds.cur_index = $urandom();
    bounds.cur_start = origin;
    bounds.next_start = origin + length;
    bounds.next_end = origin + 2 * length;
    bounds.far_end = origin + 3 * length;
  endtask

  // Drive every input between clock edges
  task automatic drive_inputs();
    logic ready_with_push;
    logic ready_without_push;
    bit want_push;

    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      enq_ready[b] = ($urandom_range(99) < enq_ready_pct);
    end
    wm_pop = wm_valid && ($urandom_range(99) < wm_pop_pct);
    for (int p = 0; p < 2; p++) begin
      if ($urandom_range(99) < table_flip_pct) table_open[p] = !table_open[p];
    end
    if (freeze_left != 0) begin
      freeze_left--;
    end else if ($urandom_range(99) < freeze_pct) begin
      freeze_left = $urandom_range(1, 8);
    end
    freeze = (freeze_left != 0);
    if (force_req && force_window == bounds.cur_index && $urandom_range(99) < force_grant_pct) begin
      shift_window(1);
    end else if ($urandom_range(999) < shift_per_mille) begin
      shift_window(($urandom_range(9) == 0) ? $urandom_range(2, 6) : 1);
    end

    // Ready must not change with push
    rec_push = 1'b1;
    #1;
    ready_with_push = rec_ready;
    rec_push = 1'b0;
    #1;
    ready_without_push = rec_ready;
    ready_checks++;
    if (ready_with_push !== ready_without_push) fail("rec_ready depends on rec_push");

    want_push = ($urandom_range(99) < push_pct);
    if (want_push && rec_ready) begin
      model_rec_t r;
      if (directed.size() != 0) begin
        r = directed.pop_front();
      end else begin
        r = random_record();
      end
      rec_data = pack_record(r);
      rec_keep_err = r.keep_err;
      rec_exclude = r.exclude;
      rec_push = 1'b1;
    end else begin
      rec_data = {8{$urandom()}};
      rec_keep_err = 1'($urandom_range(1));
      rec_exclude = EXCLUDE_W'($urandom());
    end
  endtask

  // Phases change knobs at a falling edge before the inputs for it are drawn
  task automatic run_cycles(input int unsigned count);
    repeat (count) begin
      drive_inputs();
      @(negedge clk);
    end
  endtask

  task automatic set_knobs(input int unsigned push, input int unsigned ready,
                           input int unsigned pop, input int unsigned freeze_chance,
                           input int unsigned table_flip, input int unsigned shift);
    push_pct = push;
    enq_ready_pct = ready;
    wm_pop_pct = pop;
    freeze_pct = freeze_chance;
    table_flip_pct = table_flip;
    shift_per_mille = shift;
  endtask

  task automatic set_mix(input int unsigned watermark, input int unsigned fault,
                         input int unsigned boundary);
    watermark_pct = watermark;
    fault_pct = fault;
    boundary_pct = boundary;
  endtask

  // Let every record leave and check that the lane empties
  task automatic drain();
    set_knobs(0, 100, 100, 0, 0, 0);
    force_grant_pct = 100;
    table_open = 2'b11;
    run_cycles(40);
    if (busy || wm_valid || stage[0].valid || stage[1].valid || stage[2].valid) begin
      fail("lane did not drain");
    end
  endtask

  // Queue the version, reserved-byte and exclusion cases of the specification
  task automatic queue_directed();
    model_rec_t r;
    logic [7:0] bad_versions[3];
    bad_versions = '{8'h00, 8'h03, 8'hff};

    // Versions other than 1 and 2
    foreach (bad_versions[i]) begin
      r = current_event(8'(1 + i % 2), 8'h01);
      r.version = bad_versions[i];
      directed.push_back(r);
    end

    // Version 2 events with their own fields
    for (int unsigned i = 0; i < 16; i++) begin
      directed.push_back(current_event(8'(1 + i % 2), 8'h02));
    end

    // Nonzero byte 22 or 23 of version 2
    for (int unsigned b = 22; b <= 23; b++) begin
      r = current_event(8'd1, 8'h02);
      r.reserved1[8*(b-20)+:8] = 8'($urandom_range(255, 1));
      directed.push_back(r);
    end

    // Nonzero byte 20 to 31 of version 1
    for (int unsigned b = 20; b < 32; b++) begin
      r = current_event(8'(1 + b % 2), 8'h01);
      r.reserved1[8*(b-20)+:8] = 8'($urandom_range(255, 1));
      directed.push_back(r);
    end

    // Each exclusion on an impression and a click of both versions
    for (int unsigned e = 0; e < EXCLUDE_W; e++) begin
      for (int unsigned t = 1; t <= 2; t++) begin
        r = current_event(8'(t), 8'(1 + (e + t) % 2));
        r.exclude[e] = 1'b1;
        directed.push_back(r);
      end
    end

    // Shared rejects that also carry an exclusion
    for (int unsigned k = 0; k < 4; k++) begin
      r = current_event(8'd2, 8'h02);
      r.exclude[k%EXCLUDE_W] = 1'b1;
      case (k)
        0: r.keep_err = 1'b1;
        1: r.version = 8'h07;
        2: r.rec_type = 8'h09;
        default: r.reserved1[16] = 1'b1;
      endcase
      directed.push_back(r);
    end

    // Watermarks that carry an exclusion, from an enabled and an unknown source
    for (int unsigned k = 0; k < 2 * EXCLUDE_W; k++) begin
      r = current_event(8'd3, 8'(1 + k % 2));
      r.source = (k < EXCLUDE_W) ? '0 : 16'(NUM_SOURCES);
      r.exclude[k%EXCLUDE_W] = 1'b1;
      directed.push_back(r);
    end
  endtask

  task automatic apply_reset(input int unsigned length);
    rst_n = 1'b0;
    rec_push = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int unsigned accounted();
    int unsigned total;
    total = 0;
    for (int k = OUT_REJ_KEEP; k < OUT_KINDS; k++) total += outcomes[k];
    return total;
  endfunction

  initial begin
    int unsigned accepted_before;
    real rate;
    logic [7:0] bad_versions_checked[3];
    bad_versions_checked = '{8'h00, 8'h03, 8'hff};

    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    cycle = 0;
    pushed = 0;
    foreach (outcomes[k]) outcomes[k] = 0;
    foreach (class_seen[k]) class_seen[k] = 0;
    foreach (stage[i]) stage[i].valid = 1'b0;
    prev_rst_n = 1'b0;
    freeze_left = 0;
    rst_n = 1'b0;
    rec_push = 1'b0;
    rec_data = '0;
    rec_keep_err = 1'b0;
    rec_exclude = '0;
    version2_pct = 50;
    exclude_pct = 0;
    foreach (excluded_seen[e, t]) excluded_seen[e][t] = 0;
    foreach (bad_version_seen[v]) bad_version_seen[v] = 1'b0;
    freeze = 1'b0;
    table_open = 2'b11;
    enq_ready = '1;
    wm_pop = 1'b0;
    source_enable = '1;
    force_grant_pct = 30;
    load_bounds(48'd100_000, 48'd1000);
    set_knobs(100, 100, 100, 0, 0, 0);
    set_mix(0, 0, 0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("%s: directed boundary events", NAME);
    set_mix(0, 0, 100);
    run_cycles(400);
    drain();

    $display("%s: record versions, reserved bytes and exclusions", NAME);
    load_bounds(48'd100_000, 48'd1000);
    set_mix(0, 0, 0);
    set_knobs(100, 100, 100, 0, 0, 0);
    queue_directed();
    while (directed.size() != 0) run_cycles(1);
    drain();

    $display("%s: full rate, current events only", NAME);
    load_bounds(48'd5_000_000, 48'd1_000_000);
    set_mix(0, 0, 0);
    set_knobs(100, 100, 100, 0, 0, 0);
    accepted_before = outcomes[OUT_ENQ] + outcomes[OUT_SIDE];
    begin
      int unsigned measured_cycles;
      measured_cycles = 2000;
      for (int unsigned i = 0; i < measured_cycles; i++) begin
        drive_inputs();
        // Move every event into the current window
        if (rec_push) begin
          model_rec_t r;
          r = random_record();
          r.time_ms = bounds.cur_start + TIME_W'($urandom_range(999_999));
          rec_data = pack_record(r);
          rec_keep_err = 1'b0;
          rec_exclude = r.exclude;
        end
        @(negedge clk);
      end
      drain();
      rate = real'(outcomes[OUT_ENQ] + outcomes[OUT_SIDE] - accepted_before) /
          real'(measured_cycles);
    end
    $display("MEASURED %s_classifier_events_per_cycle %0.3f", NAME, rate);
    if (rate < 0.99) fail($sformatf("full-rate throughput %0.3f events per cycle", rate));

    $display("%s: every reject reason and ignored watermarks", NAME);
    load_bounds(48'd20_000, 48'd500);
    source_enable = '0;
    for (int unsigned s = 0; s < NUM_SOURCES; s++) source_enable[s] = ($urandom_range(2) != 0);
    source_enable[0] = 1'b0;
    set_mix(30, 60, 20);
    set_knobs(90, 70, 60, 0, 0, 5);
    exclude_pct = 20;
    run_cycles(5000);
    drain();
    source_enable = '1;

    $display("%s: random traffic with moving boundaries", NAME);
    set_mix(15, 10, 30);
    set_knobs(80, 60, 70, 2, 2, 20);
    exclude_pct = 5;
    run_cycles(15000);
    set_knobs(95, 20, 40, 3, 5, 50);
    run_cycles(10000);
    drain();

    $display("%s: next window closed, then opened", NAME);
    for (int unsigned i = 0; i < 20; i++) begin
      table_open[!bounds.cur_index[0]] = 1'b0;
      set_mix(0, 0, 40);
      set_knobs(90, 80, 100, 0, 0, 0);
      force_grant_pct = 0;
      run_cycles(30);
      table_open = 2'b11;
      run_cycles(10);
    end
    force_grant_pct = 30;
    drain();

    $display("%s: boundaries move while records wait", NAME);
    set_mix(0, 0, 60);
    set_knobs(90, 10, 100, 10, 3, 150);
    run_cycles(10000);
    drain();

    $display("%s: tiny and huge windows", NAME);
    load_bounds(48'd3, 48'd1);
    set_mix(10, 5, 60);
    set_knobs(80, 60, 70, 2, 2, 30);
    run_cycles(3000);
    load_bounds(48'h1000_0000_0000, 48'h0fff_0000_0000);
    run_cycles(3000);
    drain();

    $display("%s: watermark FIFO full", NAME);
    load_bounds(48'd100_000, 48'd1000);
    set_mix(70, 0, 10);
    set_knobs(100, 90, 5, 0, 0, 0);
    run_cycles(3000);
    set_knobs(100, 90, 0, 0, 0, 0);
    run_cycles(200);
    if (wm_model.size() != WM_FIFO_DEPTH) fail("watermark FIFO did not fill");
    drain();

    $display("%s: resets in mid-traffic", NAME);
    for (int unsigned i = 0; i < 30; i++) begin
      set_mix(20, 10, 30);
      set_knobs(90, 50, 60, 2, 2, 20);
      run_cycles($urandom_range(5, 200));
      apply_reset($urandom_range(1, 4));
    end
    drain();

    $display("%s: %0d records pushed, %0d accounted, %0d dropped by reset", NAME, pushed,
             accounted(), dropped_by_reset);
    $display(
        "MEASURED %s_outcomes enq %0d side %0d wm %0d rejected %0d ignored %0d excluded %0d", NAME,
        outcomes[OUT_ENQ], outcomes[OUT_SIDE], outcomes[OUT_WM_PUSH],
        outcomes[OUT_REJ_KEEP] + outcomes[OUT_REJ_VERSION] + outcomes[OUT_REJ_TYPE] + outcomes[OUT_REJ_RESERVED],
        outcomes[OUT_WM_IGNORED], outcomes[OUT_EXCLUDED]);

    $display("%s: scenarios at %0d below %0d moved %0d next %0d future %0d force %0d", NAME,
             at_boundary, below_boundary, bounds_moved_while_held, next_released, future_released,
             force_seen);
    $display("%s: scenarios freeze %0d fifo full %0d queue refused %0d first cycle %0d", NAME,
             freeze_held, wm_full_stalls, enq_blocked, first_cycle_pushes);
    $display("%s: scenarios v2 queued %0d v2 reserved %0d v1 high reserved %0d", NAME,
             version2_queued, version2_reserved_rejects, version1_high_reserved_rejects);
    $display("%s: scenarios reject over exclusion %0d watermark with exclusion %0d key bank %0d", NAME,
             reject_over_exclusion, watermark_with_exclusion, key_bank_differs);

    // Check that every scenario was reached
    for (int k = OUT_REJ_KEEP; k < OUT_KINDS; k++) begin
      outcome_e kind;
      kind = outcome_e'(k);
      if (outcomes[k] == 0) fail($sformatf("outcome %s never seen", kind.name()));
    end
    if (pushed != accounted() + dropped_by_reset) begin
      fail($sformatf(
           "%0d pushed, %0d accounted, %0d dropped by reset", pushed, accounted(), dropped_by_reset
           ));
    end
    foreach (class_seen[k]) begin
      if (k != int'(CLASS_FUTURE) && class_seen[k] == 0) begin
        fail($sformatf("class %0d never left the lane", k));
      end
    end
    if (class_seen[int'(CLASS_FUTURE)] != 0) fail("a future event left the lane");
    if (future_released == 0) fail("no held future event was released");
    if (at_boundary == 0 || below_boundary == 0) fail("no event at or just below a boundary");
    if (bounds_moved_while_held == 0) fail("boundaries never moved under a waiting event");
    if (next_released == 0) fail("no held next event was released");
    if (force_seen == 0) fail("no force request");
    if (freeze_held == 0) fail("freeze never held an event");
    if (wm_full_stalls == 0) fail("watermark FIFO never filled");
    if (enq_blocked == 0) fail("queue never refused an event");
    if (first_cycle_pushes == 0) fail("no push in the first cycle after reset");
    if (resets_under_traffic == 0) fail("no reset under traffic");
    if (version2_queued == 0) fail("no version 2 event was queued");
    if (version2_reserved_rejects == 0) fail("no version 2 record rejected for bytes 22-23");
    if (version1_high_reserved_rejects == 0) fail("no version 1 record rejected for bytes 20-31");
    foreach (bad_versions_checked[i]) begin
      if (!bad_version_seen[bad_versions_checked[i]]) begin
        fail($sformatf("version %0d never rejected", bad_versions_checked[i]));
      end
    end
    foreach (excluded_seen[e, t]) begin
      if (excluded_seen[e][t] == 0) fail($sformatf("exclusion %0d never dropped type %0d", e, t + 1));
    end
    if (reject_over_exclusion == 0) fail("no shared reject with an exclusion");
    if (watermark_with_exclusion == 0) fail("no queued watermark with an exclusion");
    if (BANK_FROM_KEY && NUM_BANKS > 1 && key_bank_differs == 0) begin
      fail("no event whose key bank differs from its hash bank");
    end
    done = 1'b1;
  end

endmodule

module tb_lane_classifier;

  localparam int unsigned NUM_ENVS = 4;

  logic                     clk;
  bit          [NUM_ENVS-1:0] done;
  int unsigned              errors[NUM_ENVS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Full size, formal size, a single bank and a bank from the key
  tb_lane_classifier_env #(
    .NAME         ("full"),
    .SEED         (1),
    .NUM_BANKS    (4),
    .NUM_SOURCES  (64),
    .WM_FIFO_DEPTH(12)
  ) u_full (
    .clk   (clk),
    .done  (done[0]),
    .errors(errors[0])
  );

  tb_lane_classifier_env #(
    .NAME         ("small"),
    .SEED         (2),
    .NUM_BANKS    (2),
    .NUM_SOURCES  (2),
    .WM_FIFO_DEPTH(2)
  ) u_small (
    .clk   (clk),
    .done  (done[1]),
    .errors(errors[1])
  );

  tb_lane_classifier_env #(
    .NAME         ("single"),
    .SEED         (3),
    .NUM_BANKS    (1),
    .NUM_SOURCES  (1),
    .WM_FIFO_DEPTH(1)
  ) u_single (
    .clk   (clk),
    .done  (done[2]),
    .errors(errors[2])
  );

  // Bank taken from key bits 7:6
  tb_lane_classifier_env #(
    .NAME         ("key_bank"),
    .SEED         (4),
    .NUM_BANKS    (4),
    .NUM_SOURCES  (64),
    .WM_FIFO_DEPTH(12),
    .BANK_FROM_KEY(1'b1),
    .BANK_KEY_LSB (6)
  ) u_key_bank (
    .clk   (clk),
    .done  (done[3]),
    .errors(errors[3])
  );

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
