// Distinct-user counter user hash

module gtw_du_user_hash
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter int unsigned CAMPAIGNS = DU_CAMPAIGNS_DEF,
  parameter int unsigned INDEX_BITS = DU_INDEX_BITS_DEF
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic [1:0]           i_type_sel,
  input  logic                 i_rec_push,
  input  logic [RECORD_W-1:0]  i_rec_data,
  input  logic                 i_rec_keep_err,
  output logic                 o_rec_ready,
  output logic                 o_rec_push,
  output logic [RECORD_W-1:0]  o_rec_data,
  output logic                 o_rec_keep_err,
  output logic [EXCLUDE_W-1:0] o_rec_exclude,
  input  logic                 i_rec_ready,
  output logic                 o_busy
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned LAST = STAGES - 1;
  localparam int unsigned CAMPAIGN_BITS = (CAMPAIGNS > 1) ? $clog2(CAMPAIGNS) : 1;
  localparam int unsigned REST_W = DU_HASH_W - INDEX_BITS;
  localparam int unsigned RANK_MAX = REST_W + 1;

  typedef logic [DU_HASH_W-1:0] hash_t;

  // Fields that travel beside the hash
  typedef struct packed {
    logic [7:0]               version;
    logic [7:0]               rec_type;
    logic [SOURCE_W-1:0]      source;
    logic [TIME_W-1:0]        time_ms;
    logic [CAMPAIGN_BITS-1:0] campaign;
    logic                     reserved_ok;
    logic                     keep_err;
    logic [EXCLUDE_W-1:0]     exclude;
  } fields_t;

  in_record_t              in_record;
  // The reserved bytes of version 2 are judged through the whole record.
  /* verilator lint_off UNUSEDSIGNAL */
  v2_fields_t              in_v2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    in_event_ok;
  fields_t                 in_fields;

  logic [STAGES-1:0]       valid_r;
  fields_t                 fields_r[STAGES];
  hash_t                   hash_r[STAGES];
  hash_t                   hash_nxt[STAGES];
  logic [STAGES-1:0]       stage_free;

  fields_t                 out_fields;
  hash_t                   out_hash;
  logic [DU_INDEX_BITS_DEF-1:0] out_index;
  logic [REST_W-1:0]       out_rest;
  logic [DU_REG_W-1:0]     out_rank;
  logic                    out_counted;
  in_record_t              out_record;

  // Add three terms with one carry-save layer ahead of a single adder
  function automatic hash_t add3(input hash_t a, input hash_t b, input hash_t c);
    hash_t sum;
    hash_t carry;
    sum = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return sum + carry;
  endfunction

  // Rank of the bits below the index: leading zeros plus one
  function automatic logic [DU_REG_W-1:0] rank_of(input logic [REST_W-1:0] rest);
    logic [DU_REG_W-1:0] rank;
    rank = DU_REG_W'(RANK_MAX);
    for (int unsigned b = 0; b < REST_W; b++) begin
      if (rest[b]) begin
        rank = DU_REG_W'(REST_W - b);
      end
    end
    return rank;
  endfunction

  // Check the record on entry and keep only the verdicts
  always_comb begin
    in_record = in_record_t'(i_rec_data);
    in_v2 = v2_fields_t'(in_record.reserved1);
    in_event_ok = !i_rec_keep_err && record_version_ok(in_record) &&
                  ((in_record.rec_type == REC_TYPE_IMPRESSION) ||
                   (in_record.rec_type == REC_TYPE_CLICK)) &&
                  record_reserved_ok(in_record);

    in_fields.version = in_record.version;
    in_fields.rec_type = in_record.rec_type;
    in_fields.source = in_record.source;
    in_fields.time_ms = in_record.time_ms;
    in_fields.campaign = in_v2.campaign[CAMPAIGN_BITS-1:0];
    in_fields.reserved_ok = record_reserved_ok(in_record);
    in_fields.keep_err = i_rec_keep_err;

    // Give an event at most one exclusion, in the order of the checks
    in_fields.exclude = '0;
    if (in_event_ok) begin
      if (in_record.version == RECORD_VERSION) begin
        in_fields.exclude[EXCLUDE_NO_USER] = 1'b1;
      end else if (32'(in_v2.campaign) >= CAMPAIGNS) begin
        in_fields.exclude[EXCLUDE_CAMPAIGN] = 1'b1;
      end else if (in_record.rec_type == REC_TYPE_CLICK) begin
        in_fields.exclude[EXCLUDE_FILTERED] = !i_type_sel[DU_TYPE_CLICKS];
      end else begin
        in_fields.exclude[EXCLUDE_FILTERED] = !i_type_sel[DU_TYPE_IMPRESSIONS];
      end
    end
  end

  // Mix the user ID, one adder per stage
  always_comb begin
    hash_t mixed;
    hash_nxt[0] = ~in_v2.user + (in_v2.user << 21);

    mixed = hash_r[0] ^ (hash_r[0] >> 24);
    hash_nxt[1] = add3(mixed, mixed << 3, mixed << 8);

    mixed = hash_r[1] ^ (hash_r[1] >> 14);
    hash_nxt[2] = add3(mixed, mixed << 2, mixed << 4);

    mixed = hash_r[2] ^ (hash_r[2] >> 28);
    hash_nxt[3] = mixed + (mixed << 31);

    mixed = hash_r[3] ^ (hash_r[3] >> 31);
    hash_nxt[4] = add3(mixed, mixed << 7, mixed << 26);
  end

  // Ripple the stall back to the input
  always_comb begin
    logic next_free;
    next_free = i_rec_ready;
    for (int k = LAST; k >= 0; k--) begin
      stage_free[k] = !valid_r[k] || next_free;
      next_free = stage_free[k];
    end
  end

  assign o_rec_ready = stage_free[0];

  // Advance valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (stage_free[0]) begin
        valid_r[0] <= i_rec_push;
      end
      for (int unsigned k = 1; k < STAGES; k++) begin
        if (stage_free[k]) begin
          valid_r[k] <= valid_r[k-1];
        end
      end
    end
  end

  // Load fields and hash state
  always_ff @(posedge i_clk) begin
    if (stage_free[0] && i_rec_push) begin
      fields_r[0] <= in_fields;
      hash_r[0] <= hash_nxt[0];
    end
    for (int unsigned k = 1; k < STAGES; k++) begin
      if (stage_free[k] && valid_r[k-1]) begin
        fields_r[k] <= fields_r[k-1];
        hash_r[k] <= hash_nxt[k];
      end
    end
  end

  // Finish the hash and split it into index and rank
  always_comb begin
    out_fields = fields_r[LAST];
    out_hash = hash_r[LAST] ^ (hash_r[LAST] >> 33);
    out_index = '0;
    out_index[INDEX_BITS-1:0] = out_hash[DU_HASH_W-1-:INDEX_BITS];
    out_rest = out_hash[REST_W-1:0];
    out_rank = rank_of(out_rest);
    out_counted = !out_fields.keep_err && out_fields.reserved_ok &&
                  (out_fields.version == RECORD_VERSION_2) &&
                  ((out_fields.rec_type == REC_TYPE_IMPRESSION) ||
                   (out_fields.rec_type == REC_TYPE_CLICK)) &&
                  (out_fields.exclude == '0);
  end

  // Rebuild the record for the classifier. A failed reserved check is passed on as byte 14 set,
  // so that the classifier rejects the record at the same step as it would the original.
  always_comb begin
    out_record = '0;
    out_record.version = out_fields.version;
    out_record.rec_type = out_fields.rec_type;
    out_record.source = out_fields.source;
    out_record.time_ms = out_fields.time_ms;
    out_record.reserved0 = REC_RSVD0_W'(!out_fields.reserved_ok);
    if (out_counted) begin
      out_record.ad_id = du_key(INDEX_BITS, 16'(out_fields.campaign), out_index, out_rank);
    end
  end

  assign o_rec_push = valid_r[LAST] && i_rec_ready;
  assign o_rec_data = out_record;
  assign o_rec_keep_err = out_fields.keep_err;
  assign o_rec_exclude = out_fields.exclude;
  assign o_busy = |valid_r;

`ifndef SYNTHESIS
  initial begin
    a_index_bits :
    assert ((INDEX_BITS >= 1) && (INDEX_BITS <= DU_INDEX_BITS_DEF))
    else $error("INDEX_BITS must lie between 1 and %0d", DU_INDEX_BITS_DEF);
    a_campaigns :
    assert ((CAMPAIGNS >= 1) && (CAMPAIGNS <= 2 ** CAMPAIGN_FIELD_W))
    else $error("CAMPAIGNS must fit the campaign field");
    a_key_fits :
    assert (DU_KEY_INDEX_LSB + INDEX_BITS + CAMPAIGN_BITS <= KEY_W)
    else $error("update key does not fit the ad ID field");
  end

  a_push_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_push |-> o_rec_ready);
  a_push_out_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_push |-> i_rec_ready);
  a_exclude_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[LAST] |-> $onehot0(
      o_rec_exclude
  ));
  a_exclude_events_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[LAST] && (o_rec_exclude != '0) |->
      !out_fields.keep_err && out_fields.reserved_ok && (out_fields.rec_type != REC_TYPE_WATERMARK));
  a_rank_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[LAST] |-> (out_rank >= 1) && (32'(out_rank) <= RANK_MAX));
  a_held_stage_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[LAST] && !i_rec_ready |=> valid_r[LAST] && $stable(o_rec_data) &&
                                      $stable(o_rec_exclude) && $stable(o_rec_keep_err));
  a_type_sel_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy || i_rec_push |=> $stable(
      i_type_sel
  ));
`endif

endmodule
