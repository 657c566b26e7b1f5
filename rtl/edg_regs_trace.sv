module edg_regs_trace
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter trace_config_t RESET_CONFIG = '0,
    parameter logic [TIMEOUT_W-1:0] RESET_REPLAY_TIMEOUT = '0
) (
    input logic clk,
    input logic rst_n,

    // register access inside the global block
    input  logic                  write_i,
    input  logic [           7:0] offset_i,
    input  logic [APB_DATA_W-1:0] write_data_i,
    input  logic [APB_DATA_W-1:0] write_mask_i,
    output logic [APB_DATA_W-1:0] read_data_o,
    output logic                  read_mapped_o,

    // capture and replay control
    output trace_config_t                  config_o,
    output trace_command_t                 command_o,
    output logic           [TIMEOUT_W-1:0] replay_timeout_o,

    // status and events
    input  trace_status_t              trace_status_i,
    input  logic                       trace_stopped_i,
    input  replay_status_t             replay_status_i,
    input  divergence_t                divergence_i,
    input  logic                       replay_diverged_i,
    input  logic                       replay_done_i,
    output logic           [IRQ_W-1:0] irq_set_o
);

  localparam int unsigned TIME_HI_W = TIME_W - APB_DATA_W;
  localparam int unsigned DIVERGENCE_WORDS = RECORD_W / APB_DATA_W;

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // trace configuration, taken by the capture control at each arm
  trace_config_t                  config_q;
  trace_config_t                  config_next;
  logic                           config_write;
  logic          [ TIMEOUT_W-1:0] replay_timeout_q;
  logic          [APB_DATA_W-1:0] merged;

  assign merged = merge(read_data_o, write_data_i, write_mask_i);

  always_comb begin
    config_next  = config_q;
    config_write = write_i;
    unique case (offset_i)
      REG_TRACE_CTRL[7:0]: begin
        config_next.best_effort    = merged[2];
        config_next.host_trigger   = merged[4];
        config_next.range_trigger  = merged[5];
        config_next.window_trigger = merged[6];
      end
      REG_TRACE_HOST_MASK[7:0]: begin
        config_next.host_mask = MAX_HOSTS'(merged[NUM_HOSTS-1:0]);
      end
      REG_TRACE_RANGE_BASE_LO[7:0]: begin
        config_next.range_base[APB_DATA_W-1:0] = merged;
      end
      REG_TRACE_RANGE_BASE_HI[7:0]: begin
        config_next.range_base[POOL_LINE_W-1:APB_DATA_W] = merged[POOL_LINE_W-APB_DATA_W-1:0];
      end
      REG_TRACE_RANGE_LIMIT_LO[7:0]: begin
        config_next.range_limit[APB_DATA_W-1:0] = merged;
      end
      REG_TRACE_RANGE_LIMIT_HI[7:0]: begin
        config_next.range_limit[POOL_LINE_W-1:APB_DATA_W] = merged[POOL_LINE_W-APB_DATA_W-1:0];
      end
      REG_TRACE_WINDOW_START_LO[7:0]: begin
        config_next.window_start[APB_DATA_W-1:0] = merged;
      end
      REG_TRACE_WINDOW_START_HI[7:0]: begin
        config_next.window_start[TIME_W-1:APB_DATA_W] = merged[TIME_HI_W-1:0];
      end
      REG_TRACE_WINDOW_END_LO[7:0]: begin
        config_next.window_end[APB_DATA_W-1:0] = merged;
      end
      REG_TRACE_WINDOW_END_HI[7:0]: begin
        config_next.window_end[TIME_W-1:APB_DATA_W] = merged[TIME_HI_W-1:0];
      end
      REG_TRACE_RECORD_LIMIT[7:0]: config_next.record_limit = merged;
      REG_TRACE_URGENT[7:0]:       config_next.urgent = merged[URGENT_W-1:0];
      default:                     config_write = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) config_q <= RESET_CONFIG;
    else if (config_write) config_q <= config_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) replay_timeout_q <= RESET_REPLAY_TIMEOUT;
    else if (write_i && (offset_i == REG_REPLAY_TIMEOUT[7:0]))
      replay_timeout_q <= merged[TIMEOUT_W-1:0];
  end

  assign config_o         = config_q;
  assign replay_timeout_o = replay_timeout_q;

  // commands, pulsed in the cycle after the access phase
  trace_command_t command_q;
  trace_command_t command_next;
  logic           trace_ctrl_write;
  logic           replay_ctrl_write;

  assign trace_ctrl_write = write_i && (offset_i == REG_TRACE_CTRL[7:0]) && write_mask_i[0];
  assign replay_ctrl_write = write_i && (offset_i == REG_REPLAY_CTRL[7:0]) && write_mask_i[0];

  assign command_next.arm = trace_ctrl_write && write_data_i[0];
  assign command_next.stop = trace_ctrl_write && write_data_i[1];
  assign command_next.replay_start = replay_ctrl_write && write_data_i[0];
  assign command_next.replay_abort = replay_ctrl_write && write_data_i[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_q <= '0;
    else command_q <= command_next;
  end

  assign command_o = command_q;

  // interrupt events
  always_comb begin
    irq_set_o                      = '0;
    irq_set_o[IRQ_TRACE_STOPPED]   = trace_stopped_i;
    irq_set_o[IRQ_REPLAY_DIVERGED] = replay_diverged_i;
    irq_set_o[IRQ_REPLAY_DONE]     = replay_done_i;
  end

  // read
  logic [APB_DATA_W-1:0] trace_ctrl_word;
  logic [APB_DATA_W-1:0] trace_status_word;
  logic [APB_DATA_W-1:0] replay_status_word;
  logic [APB_DATA_W-1:0] host_mask_word;
  logic [APB_DATA_W-1:0] range_base_low_word;
  logic [APB_DATA_W-1:0] range_base_high_word;
  logic [APB_DATA_W-1:0] range_limit_low_word;
  logic [APB_DATA_W-1:0] range_limit_high_word;
  logic [APB_DATA_W-1:0] window_start_low_word;
  logic [APB_DATA_W-1:0] window_start_high_word;
  logic [APB_DATA_W-1:0] window_end_low_word;
  logic [APB_DATA_W-1:0] window_end_high_word;
  logic [DIVERGENCE_WORDS-1:0][APB_DATA_W-1:0] divergence_words;

  assign trace_ctrl_word = {
    25'd0,
    config_q.window_trigger,
    config_q.range_trigger,
    config_q.host_trigger,
    1'b0,
    config_q.best_effort,
    2'd0
  };
  assign trace_status_word = {
    22'd0,
    trace_status_i.damaged,
    trace_status_i.lost,
    1'b0,
    trace_status_i.stop_cause,
    trace_status_i.refused,
    trace_status_i.stopped,
    trace_status_i.capturing,
    trace_status_i.armed
  };
  assign replay_status_word = {
    28'd0,
    replay_status_i.refused,
    replay_status_i.done,
    replay_status_i.diverged,
    replay_status_i.active
  };
  assign host_mask_word = APB_DATA_W'(config_q.host_mask[NUM_HOSTS-1:0]);
  assign range_base_low_word = config_q.range_base[APB_DATA_W-1:0];
  assign range_base_high_word = APB_DATA_W'(config_q.range_base[POOL_LINE_W-1:APB_DATA_W]);
  assign range_limit_low_word = config_q.range_limit[APB_DATA_W-1:0];
  assign range_limit_high_word = APB_DATA_W'(config_q.range_limit[POOL_LINE_W-1:APB_DATA_W]);
  assign window_start_low_word = config_q.window_start[APB_DATA_W-1:0];
  assign window_start_high_word = APB_DATA_W'(config_q.window_start[TIME_W-1:APB_DATA_W]);
  assign window_end_low_word = config_q.window_end[APB_DATA_W-1:0];
  assign window_end_high_word = APB_DATA_W'(config_q.window_end[TIME_W-1:APB_DATA_W]);

  for (genvar w = 0; w < DIVERGENCE_WORDS; w++) begin : g_divergence_word
    assign divergence_words[w] = divergence_i[APB_DATA_W*w+:APB_DATA_W];
  end

  always_comb begin
    read_data_o   = '0;
    read_mapped_o = 1'b1;
    unique case (offset_i)
      REG_TRACE_CTRL[7:0]: read_data_o = trace_ctrl_word;
      REG_TRACE_STATUS[7:0]: read_data_o = trace_status_word;
      REG_TRACE_HOST_MASK[7:0]: read_data_o = host_mask_word;
      REG_TRACE_RANGE_BASE_LO[7:0]: read_data_o = range_base_low_word;
      REG_TRACE_RANGE_BASE_HI[7:0]: read_data_o = range_base_high_word;
      REG_TRACE_RANGE_LIMIT_LO[7:0]: read_data_o = range_limit_low_word;
      REG_TRACE_RANGE_LIMIT_HI[7:0]: read_data_o = range_limit_high_word;
      REG_TRACE_WINDOW_START_LO[7:0]: read_data_o = window_start_low_word;
      REG_TRACE_WINDOW_START_HI[7:0]: read_data_o = window_start_high_word;
      REG_TRACE_WINDOW_END_LO[7:0]: read_data_o = window_end_low_word;
      REG_TRACE_WINDOW_END_HI[7:0]: read_data_o = window_end_high_word;
      REG_TRACE_RECORD_LIMIT[7:0]: read_data_o = config_q.record_limit;
      REG_TRACE_URGENT[7:0]: read_data_o = APB_DATA_W'(config_q.urgent);
      REG_REPLAY_CTRL[7:0]: read_data_o = '0;
      REG_REPLAY_STATUS[7:0]: read_data_o = replay_status_word;
      REG_REPLAY_TIMEOUT[7:0]: read_data_o = APB_DATA_W'(replay_timeout_q);
      REG_REPLAY_DIV0[7:0]: read_data_o = divergence_words[0];
      REG_REPLAY_DIV0[7:0] + 8'h04: read_data_o = divergence_words[1];
      REG_REPLAY_DIV0[7:0] + 8'h08: read_data_o = divergence_words[2];
      REG_REPLAY_DIV0[7:0] + 8'h0C: read_data_o = divergence_words[3];
      default: read_mapped_o = 1'b0;
    endcase
  end

endmodule
