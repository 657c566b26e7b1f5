module edg_arbiter_inflight
  import edg_pkg::*;
#(
    parameter  int unsigned LOOKUPS  = 9,
    parameter  int unsigned TRACKERS = 192,
    localparam int unsigned BUCKET_W = 11
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic      [       LOOKUPS-1:0][POOL_LINE_W-1:0] head_line_i,
    input  logic                                            commit_valid_i,
    input  logic                                            commit_strict_i,
    input  logic      [  TRACKER_ID_W-1:0]                  commit_entry_i,
    input  logic      [   POOL_LINE_W-1:0]                  commit_line_i,
    input  complete_t [COMPLETE_PORTS-1:0]                  complete_i,
    output logic      [       LOOKUPS-1:0]                  head_busy_o,
    output logic                                            host_clear_o
);

  localparam int unsigned BUCKETS = 1 << BUCKET_W;
  localparam int unsigned COMPLETIONS = COMPLETE_PORTS;
  localparam int unsigned FILL_W = 2;

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [TRACKERS-1:0] entry_vector_t;

  // the bucket of a line folds its pool line into BUCKET_W bits
  function automatic bucket_t bucket_of(input logic [POOL_LINE_W-1:0] line);
    logic [4*BUCKET_W-1:0] padded;
    padded = (4 * BUCKET_W)'(line);
    return padded[BUCKET_W-1:0] ^ padded[2*BUCKET_W-1:BUCKET_W] ^
        padded[3*BUCKET_W-1:2*BUCKET_W] ^ padded[4*BUCKET_W-1:3*BUCKET_W];
  endfunction

  function automatic entry_vector_t decode(input logic [TRACKER_ID_W-1:0] entry);
    entry_vector_t onehot;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      onehot[i] = (entry == TRACKER_ID_W'(i));
    end
    return onehot;
  endfunction

  // committed host and eviction entries
  logic    grant_counted;
  bucket_t grant_bucket;

  assign grant_counted = commit_valid_i && commit_strict_i;
  assign grant_bucket  = bucket_of(commit_line_i);

  // per-entry table
  entry_vector_t entry_counted_q;
  entry_vector_t entry_host_q;
  bucket_t       entry_bucket_q  [TRACKERS];
  entry_vector_t grant_hit;
  entry_vector_t complete_hit;

  assign grant_hit = commit_valid_i ? decode(commit_entry_i) : '0;

  always_comb begin
    complete_hit = '0;
    for (int unsigned k = 0; k < COMPLETIONS; k++) begin
      if (complete_i[k].valid) complete_hit = complete_hit | decode(complete_i[k].entry);
    end
  end

  // a grant and a completion never name one entry in one cycle, because an entry is
  // allocated again only after it has completed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_counted_q <= '0;
      entry_host_q <= '0;
    end else begin
      entry_counted_q <= (entry_counted_q & ~complete_hit) | (grant_counted ? grant_hit : '0);
      entry_host_q <= (entry_host_q & ~complete_hit) | (commit_valid_i ? grant_hit : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (grant_hit[i]) entry_bucket_q[i] <= grant_bucket;
    end
  end

  // completion read, registered
  // The table read is a wide multiplexer, so the counts fall one cycle after the
  // completion. A line then stays reported in flight one cycle longer, which only delays it.
  logic    [COMPLETIONS-1:0] drop_counted_q;
  logic    [COMPLETIONS-1:0] drop_host_q;
  bucket_t [COMPLETIONS-1:0] drop_bucket_q;
  logic    [COMPLETIONS-1:0] read_counted;
  logic    [COMPLETIONS-1:0] read_host;
  bucket_t [COMPLETIONS-1:0] read_bucket;

  always_comb begin
    for (int unsigned k = 0; k < COMPLETIONS; k++) begin
      entry_vector_t hit;
      hit = decode(complete_i[k].entry);
      read_counted[k] = complete_i[k].valid && |(entry_counted_q & hit);
      read_host[k] = complete_i[k].valid && |(entry_host_q & hit);
      read_bucket[k] = '0;
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        read_bucket[k] = read_bucket[k] | (entry_bucket_q[i] & {BUCKET_W{hit[i]}});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_counted_q <= '0;
      drop_host_q <= '0;
    end else begin
      drop_counted_q <= read_counted;
      drop_host_q <= read_host;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < COMPLETIONS; k++) begin
      if (read_counted[k]) drop_bucket_q[k] <= read_bucket[k];
    end
  end

  // bucket counts
  // A head or a victim is granted only while its bucket is empty, and the bucket sees a grant two
  // picks late, so at most three entries share a bucket.
  logic [ FILL_W-1:0] bucket_fill_q[BUCKETS];
  logic [BUCKETS-1:0] bucket_busy;

  for (genvar b = 0; b < BUCKETS; b++) begin : g_bucket
    logic raise;
    logic [FILL_W-1:0] drops;

    assign raise = grant_counted && (grant_bucket == bucket_t'(b));

    always_comb begin
      drops = '0;
      for (int unsigned k = 0; k < COMPLETIONS; k++) begin
        drops = drops + FILL_W'(drop_counted_q[k] && (drop_bucket_q[k] == bucket_t'(b)));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bucket_fill_q[b] <= '0;
      end else if (raise || (drops != '0)) begin
        bucket_fill_q[b] <= bucket_fill_q[b] + FILL_W'(raise) - drops;
      end
    end

    assign bucket_busy[b] = (bucket_fill_q[b] != '0);
  end

  // head lookup
  always_comb begin
    for (int unsigned h = 0; h < LOOKUPS; h++) begin
      head_busy_o[h] = bucket_busy[bucket_of(head_line_i[h])];
    end
  end

  // host and eviction entries in flight, for the start drain
  logic [TRACKER_COUNT_W-1:0] host_count_q;
  logic [TRACKER_COUNT_W-1:0] host_drops;

  always_comb begin
    host_drops = '0;
    for (int unsigned k = 0; k < COMPLETIONS; k++) begin
      host_drops = host_drops + TRACKER_COUNT_W'(drop_host_q[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_count_q <= '0;
    end else if (commit_valid_i || (drop_host_q != '0)) begin
      host_count_q <= host_count_q + TRACKER_COUNT_W'(commit_valid_i) - host_drops;
    end
  end

  assign host_clear_o = (host_count_q == '0);

endmodule
