// Hot campaign storm

// Helpers, kept in a class so that each is compiled once
class storm_steps;
  static function automatic void make_bank_keys(int unsigned bank, int unsigned count, ref bit [31:0] keys[$]);
    bit seen[bit [31:0]];
    keys.delete();
    while (keys.size() < count) begin
      bit [31:0] hash = $urandom;
      bit [31:0] key;
      hash[1:0] = 2'(bank);
      key = key_from_hash(hash);
      if (seen.exists(key)) continue;
      seen[key] = 1;
      keys.push_back(key);
    end
  endfunction
endclass

localparam longint unsigned STORM_HOT_CYCLES = 10_000;
localparam longint unsigned STORM_SPREAD_CYCLES = 6_000;
localparam int unsigned STORM_SPREAD_KEYS = 4_096;

// Distinct keys whose hash selects one bank
function automatic void make_bank_keys(int unsigned bank, int unsigned count, ref bit [31:0] keys[$]);
  storm_steps::make_bank_keys(bank, count, keys);
endfunction

task automatic test_storm();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  bit [31:0] hot_key;
  int unsigned spread_bank;
  longint unsigned expected[NUM_LANES][NUM_BANKS];
  int unsigned hot_spread;
  int unsigned hot_wait;
  deadline = cycle + 600_000;
  cfg.origin = 0;
  cfg.window_len = 10_000_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  hot_key = $urandom;
  spread_bank = (bank_of(hot_key) + 1) % NUM_BANKS;
  if (key_hash(key_from_hash(32'h1234_5678)) != 32'h1234_5678) tb_error("hash inverse is wrong");
  wait_init();
  start_run(cfg);

  // All four lanes send one key at full rate
  $display("storm: hot key %h in bank %0d for %0d cycles", hot_key, bank_of(hot_key), STORM_HOT_CYCLES);
  stream.keys.push_back(hot_key);
  stream.events_left = 64'd1_000_000_000;
  stream.rate = 0;
  stream.time_base = 1_000;
  stream.time_spread = 100_000;
  source_probability = '{1.0, 1.0};
  first_head_key = hot_key;
  head_checked = 0;
  fairness_on = 1;
  run_traffic_for(stream, STORM_HOT_CYCLES);
  hot_spread = fair_spread_max;
  hot_wait = head_wait_max;

  // Then spread keys that all land in one bank
  $display("storm: %0d keys of bank %0d for %0d cycles", STORM_SPREAD_KEYS, spread_bank, STORM_SPREAD_CYCLES);
  make_bank_keys(spread_bank, STORM_SPREAD_KEYS, stream.keys);
  run_traffic_for(stream, STORM_SPREAD_CYCLES);
  stream.events_left = 0;
  repeat (2_000) @(negedge clk);
  fairness_on = 0;
  source_probability = '{0.5, 0.5};

  // Records served at the observation points match the records sent
  foreach (expected[lane, bank]) expected[lane][bank] = 0;
  foreach (model.events[index]) expected[model.events[index].lane][bank_of(model.events[index].ad)]++;
  foreach (expected[lane, bank])
    if (served_records[lane][bank] != expected[lane][bank])
      tb_error($sformatf("lane %0d bank %0d: %0d records served at the observation points, %0d accepted", lane, bank,
                         served_records[lane][bank], expected[lane][bank]));

  finish_run();
  $display("MEASURED storm hot_phase spread=%0d head_wait=%0d", hot_spread, hot_wait);
  $display("MEASURED storm spread=%0d (limit %0d) head_wait=%0d (limit %0d) events=%0d backpressure=%0d/%0d",
           fair_spread_max, FAIR_SPREAD_LIMIT, head_wait_max, HEAD_WAIT_LIMIT, last_counters[CNT_EVENTS_IN],
           last_counters[CNT_BACKPRESSURE_PORT0], last_counters[CNT_BACKPRESSURE_PORT1]);
  if (fair_spread_max > FAIR_SPREAD_LIMIT)
    tb_error($sformatf("records served to backlogged lanes differ by %0d", fair_spread_max));
  if (head_wait_max > HEAD_WAIT_LIMIT) tb_error($sformatf("a queue head waited %0d cycles", head_wait_max));
  run_groupby();
endtask
