module edg_trace_ring
  import edg_pkg::*;
#(
    parameter  int unsigned LOG_RECORDS = 8192,
    localparam int unsigned RING_LINES  = LOG_RECORDS / RECORDS_PER_LINE,
    localparam int unsigned RING_W      = $clog2(RING_LINES)
) (
    input logic clk,
    input logic rst_n,

    // pointer reset at an arm or a replay start, and the replay mode
    input logic log_ring_clear_i,
    input logic log_ring_replay_i,

    // full lines from the packer, which are never marked
    // verilator lint_off UNUSEDSIGNAL
    input  log_line_t pack_ring_line_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      ring_pack_take_o,

    // spill reads into the staging buffer
    input  logic              spill_ring_room_i,
    output logic              ring_spill_valid_o,
    output logic [RING_W-1:0] ring_spill_index_o,
    output logic [DATA_W-1:0] ring_spill_data_o,

    // log reads in replay and their data
    input  logic                    spill_ring_issue_i,
    output logic       [RING_W-1:0] ring_spill_issue_index_o,
    output logic                    ring_spill_issue_room_o,
    input  log_rdata_t              tracker_ring_rdata_i,
    input  logic                    spill_ring_doomed_i,

    // lines toward the replay sequencer
    output log_line_t ring_replay_line_o,
    input  logic      replay_ring_pop_i,

    output logic [RING_W:0] ring_log_used_o
);

  logic [    RING_W-1:0] write_index_q;
  logic [    RING_W-1:0] read_index_q;
  logic [      RING_W:0] used_q;
  logic [      RING_W:0] unread_q;
  logic [RING_LINES-1:0] filled_q;
  logic                  spill_h1_q;
  logic [    RING_W-1:0] spill_index_h1_q;
  logic                  present_h1_q;
  logic                  present_valid_q;
  logic                  present_failed_q;
  logic [    DATA_W-1:0] present_data_q;

  // port users. Log read data has no back-pressure, so a fill always takes the port.
  logic                  fill;
  logic                  line_write;
  logic                  present_read;
  logic                  spill_read;
  logic                  ring_full;
  logic                  present_valid;
  logic                  pop;
  logic [    RING_W-1:0] fill_index;
  logic                  fill_failed;

  // A failed log read marks the line it fills, and a read of the damaged region line is marked
  // whatever its response, so a stale line of an earlier capture is never replayed.
  assign fill_index = tracker_ring_rdata_i.index[RING_W-1:0];
  assign fill_failed = tracker_ring_rdata_i.resp[1] || tracker_ring_rdata_i.poison ||
      spill_ring_doomed_i;
  assign ring_full = used_q[RING_W];

  // a line left over from an ended replay is never shown, and the next start drops it
  assign present_valid = present_valid_q && log_ring_replay_i;
  assign pop = replay_ring_pop_i && present_valid;

  assign fill = !log_ring_clear_i && log_ring_replay_i && tracker_ring_rdata_i.valid;
  assign line_write = !log_ring_clear_i && !fill && pack_ring_line_i.valid && !ring_full;
  assign present_read = !log_ring_clear_i && !fill && !line_write && log_ring_replay_i &&
      !present_valid_q && !present_h1_q && filled_q[read_index_q];
  assign spill_read = !log_ring_clear_i && !fill && !line_write && !present_read &&
      (unread_q != '0) && spill_ring_room_i;

  logic              ram_enable;
  logic              ram_write;
  logic [RING_W-1:0] ram_address;
  logic [DATA_W-1:0] ram_write_data;
  logic [DATA_W-1:0] ram_read_data;

  assign ram_enable = fill || line_write || present_read || spill_read;
  assign ram_write = fill || line_write;
  assign ram_address = fill ? fill_index : (line_write ? write_index_q : read_index_q);
  assign ram_write_data = fill ? tracker_ring_rdata_i.data : pack_ring_line_i.data;

  edg_ram_1rw #(
      .WIDTH(DATA_W),
      .DEPTH(RING_LINES)
  ) u_ram (
      .clk         (clk),
      .enable_i    (ram_enable),
      .write_i     (ram_write),
      .address_i   (ram_address),
      .write_data_i(ram_write_data),
      .read_data_o (ram_read_data)
  );

  // pointers
  logic producer_step;
  logic consumer_step;
  logic used_up;
  logic used_down;

  assign producer_step = line_write || spill_ring_issue_i;
  assign consumer_step = present_read || spill_read;
  assign used_up = producer_step;
  assign used_down = spill_h1_q || pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      used_q        <= '0;
      unread_q      <= '0;
    end else if (log_ring_clear_i) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      used_q        <= '0;
      unread_q      <= '0;
    end else begin
      if (producer_step) write_index_q <= write_index_q + 1'b1;
      if (consumer_step) read_index_q <= read_index_q + 1'b1;
      if (used_up != used_down) used_q <= used_up ? used_q + 1'b1 : used_q - 1'b1;
      if (line_write != spill_read) unread_q <= line_write ? unread_q + 1'b1 : unread_q - 1'b1;
    end
  end

  // lines filled by log read data, in any order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else if (log_ring_clear_i) begin
      filled_q <= '0;
    end else if (fill || present_read) begin
      for (int unsigned i = 0; i < RING_LINES; i++) begin
        if (fill && fill_index == RING_W'(i)) begin
          filled_q[i] <= 1'b1;
        end else if (present_read && read_index_q == RING_W'(i)) begin
          filled_q[i] <= 1'b0;
        end
      end
    end
  end

  // ram output registered into the staging buffer or the presented line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_h1_q      <= 1'b0;
      present_h1_q    <= 1'b0;
      present_valid_q <= 1'b0;
    end else if (log_ring_clear_i) begin
      spill_h1_q      <= 1'b0;
      present_h1_q    <= 1'b0;
      present_valid_q <= 1'b0;
    end else begin
      spill_h1_q   <= spill_read;
      present_h1_q <= present_read;
      if (present_h1_q) begin
        present_valid_q <= 1'b1;
      end else if (pop) begin
        present_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (spill_read) begin
      spill_index_h1_q <= read_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (present_h1_q) begin
      present_data_q <= ram_read_data;
    end
  end

  // Replay stops at the first marked line in region order, because the channel diverges there
  // or is done before it, so only the earliest mark is kept instead of a bit for every line.
  // Marks are ordered by their distance from the read pointer, which no unread line passes.
  logic              mark_valid_q;
  logic [RING_W-1:0] mark_index_q;
  logic [RING_W-1:0] fill_distance;
  logic [RING_W-1:0] mark_distance;
  logic              mark_reached;
  logic              mark_take;

  assign fill_distance = fill_index - read_index_q;
  assign mark_distance = mark_index_q - read_index_q;
  assign mark_reached = present_read && mark_valid_q && (read_index_q == mark_index_q);
  assign mark_take = fill && fill_failed && (!mark_valid_q || (fill_distance < mark_distance));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
      mark_index_q <= '0;
    end else if (log_ring_clear_i) begin
      mark_valid_q <= 1'b0;
      mark_index_q <= '0;
    end else if (mark_take) begin
      mark_valid_q <= 1'b1;
      mark_index_q <= fill_index;
    end else if (mark_reached) begin
      mark_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_failed_q <= 1'b0;
    end else if (present_read) begin
      present_failed_q <= mark_reached;
    end
  end

  assign ring_pack_take_o = line_write;
  assign ring_spill_valid_o = spill_h1_q;
  assign ring_spill_index_o = spill_index_h1_q;
  assign ring_spill_data_o = ram_read_data;
  assign ring_spill_issue_index_o = write_index_q;
  assign ring_spill_issue_room_o = !ring_full;
  assign ring_replay_line_o.valid = present_valid;
  assign ring_replay_line_o.failed = present_failed_q;
  assign ring_replay_line_o.data = present_data_q;
  assign ring_log_used_o = used_q;

endmodule
