module edg_regs_channel
  import edg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access inside the channel block
    input  logic                  write_i,
    input  logic [           5:0] offset_i,
    input  logic [APB_DATA_W-1:0] write_data_i,
    input  logic [APB_DATA_W-1:0] write_mask_i,
    output logic [APB_DATA_W-1:0] read_data_o,
    output logic                  read_mapped_o,

    // replay length and events
    output logic            [COUNT_W-1:0] replay_length_o,
    input  channel_event_t                event_i,
    input  trace_counters_t               counters_i
);

  localparam int unsigned EVENT_COUNTERS = 5;
  localparam int unsigned COUNT_GRANTS = 0;
  localparam int unsigned COUNT_READS = 1;
  localparam int unsigned COUNT_WRITES = 2;
  localparam int unsigned COUNT_MEM_ERRORS = 3;
  localparam int unsigned COUNT_POISON = 4;

  // counters
  logic [EVENT_COUNTERS-1:0]                 count_enable;
  logic [EVENT_COUNTERS-1:0][APB_DATA_W-1:0] count;

  assign count_enable[COUNT_GRANTS]     = event_i.grant;
  assign count_enable[COUNT_READS]      = event_i.read_beat;
  assign count_enable[COUNT_WRITES]     = event_i.write_beat;
  assign count_enable[COUNT_MEM_ERRORS] = event_i.mem_error;
  assign count_enable[COUNT_POISON]     = event_i.poison;

  for (genvar i = 0; i < EVENT_COUNTERS; i++) begin : g_counter
    edg_counter #(
        .WIDTH      (APB_DATA_W),
        .INCREMENT_W(1),
        .SATURATE   (1'b0)
    ) u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .enable_i   (count_enable[i]),
        .increment_i(1'b1),
        .count_o    (count[i])
    );
  end

  // replay length
  logic [COUNT_W-1:0] replay_length_q;
  logic               replay_length_write;

  assign replay_length_write = write_i && (offset_i == CREG_REPLAY_LENGTH[5:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) replay_length_q <= '0;
    else if (replay_length_write)
      replay_length_q <= (replay_length_q & ~write_mask_i) | (write_data_i & write_mask_i);
  end

  assign replay_length_o = replay_length_q;

  // damaged region line
  logic [APB_DATA_W-1:0] damaged_low_word;
  logic [APB_DATA_W-1:0] damaged_high_word;

  assign damaged_low_word = counters_i.damage.line[APB_DATA_W-1:0];
  assign damaged_high_word = {
    counters_i.damage.valid,
    (APB_DATA_W - 1 - (POOL_LINE_W - APB_DATA_W))'(0),
    counters_i.damage.line[POOL_LINE_W-1:APB_DATA_W]
  };

  // read
  always_comb begin
    read_data_o   = '0;
    read_mapped_o = 1'b1;
    unique case (offset_i)
      CREG_GRANTS[5:0]:           read_data_o = count[COUNT_GRANTS];
      CREG_READS[5:0]:            read_data_o = count[COUNT_READS];
      CREG_WRITES[5:0]:           read_data_o = count[COUNT_WRITES];
      CREG_MEM_ERRORS[5:0]:       read_data_o = count[COUNT_MEM_ERRORS];
      CREG_POISON[5:0]:           read_data_o = count[COUNT_POISON];
      CREG_TRACE_RECORDS[5:0]:    read_data_o = counters_i.records;
      CREG_TRACE_DROPPED[5:0]:    read_data_o = counters_i.dropped;
      CREG_REPLAY_LENGTH[5:0]:    read_data_o = replay_length_q;
      CREG_TRACE_SPILLED[5:0]:    read_data_o = counters_i.spilled;
      CREG_TRACE_DAMAGED_LO[5:0]: read_data_o = damaged_low_word;
      CREG_TRACE_DAMAGED_HI[5:0]: read_data_o = damaged_high_word;
      default:                    read_mapped_o = 1'b0;
    endcase
  end

endmodule
