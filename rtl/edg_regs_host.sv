module edg_regs_host
  import edg_pkg::*;
#(
    parameter int unsigned  NUM_CHANNELS = 4,
    parameter host_config_t RESET_CONFIG = '0
) (
    input logic clk,
    input logic rst_n,

    // register access inside the host block
    input  logic                  write_i,
    input  logic [           5:0] offset_i,
    input  logic [APB_DATA_W-1:0] write_data_i,
    input  logic [APB_DATA_W-1:0] write_mask_i,
    input  logic                  commit_i,
    output logic [APB_DATA_W-1:0] read_data_o,
    output logic                  read_mapped_o,

    // configuration and restart
    output host_config_t config_o,
    output logic         restart_o,

    // status and events
    input host_state_t state_i,
    input logic        request_i,
    // the request flag is not counted here, REQ_COUNT takes request_i from the ingress
    /* verilator lint_off UNUSEDSIGNAL */
    input host_event_t event_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // offset decode
  logic                    min_rate_offset;
  logic [CHANNEL_ID_W-1:0] min_rate_channel;

  assign min_rate_offset  = (offset_i[5:4] == HREG_MIN_RATE[5:4])
                         && (32'(offset_i[3:2]) < NUM_CHANNELS) && (offset_i[1:0] == 2'b00);
  assign min_rate_channel = offset_i[3:2];

  // pending and active copies
  host_config_t pending_q;
  host_config_t active_q;
  host_config_t pending_next;

  logic [APB_DATA_W-1:0] weight_word;
  logic [APB_DATA_W-1:0] max_rate_word;
  logic [APB_DATA_W-1:0] max_depth_word;
  logic [APB_DATA_W-1:0] min_depth_word;
  logic [APB_DATA_W-1:0] tracker_word;
  logic [APB_DATA_W-1:0] credits_word;
  logic [APB_DATA_W-1:0] min_rate_word;

  assign weight_word    = APB_DATA_W'(pending_q.weight);
  assign max_rate_word  = APB_DATA_W'(pending_q.max_rate);
  assign max_depth_word = APB_DATA_W'(pending_q.max_depth);
  assign min_depth_word = APB_DATA_W'(pending_q.min_depth);
  assign tracker_word   = {7'd0, pending_q.tracker_cap, 7'd0, pending_q.tracker_reserve};
  assign credits_word   = {19'd0, pending_q.write_credits, 3'd0, pending_q.read_credits};
  assign min_rate_word  = APB_DATA_W'(pending_q.min_rate[min_rate_channel]);

  // only the field bits of a merged word are stored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pending_next = pending_q;
    merged       = '0;
    if (write_i) begin
      unique case (offset_i)
        HREG_WEIGHT[5:0]: begin
          merged              = merge(weight_word, write_data_i, write_mask_i);
          pending_next.weight = merged[WEIGHT_W-1:0];
        end
        HREG_MAX_RATE[5:0]: begin
          merged                = merge(max_rate_word, write_data_i, write_mask_i);
          pending_next.max_rate = merged[RATE_W-1:0];
        end
        HREG_MAX_DEPTH[5:0]: begin
          merged                 = merge(max_depth_word, write_data_i, write_mask_i);
          pending_next.max_depth = merged[DEPTH_W-1:0];
        end
        HREG_MIN_DEPTH[5:0]: begin
          merged                 = merge(min_depth_word, write_data_i, write_mask_i);
          pending_next.min_depth = merged[DEPTH_W-1:0];
        end
        HREG_TRACKER[5:0]: begin
          merged                       = merge(tracker_word, write_data_i, write_mask_i);
          pending_next.tracker_reserve = merged[TRACKER_COUNT_W-1:0];
          pending_next.tracker_cap     = merged[16+TRACKER_COUNT_W-1:16];
        end
        HREG_CREDITS[5:0]: begin
          merged                     = merge(credits_word, write_data_i, write_mask_i);
          pending_next.read_credits  = merged[CREDIT_W-1:0];
          pending_next.write_credits = merged[8+CREDIT_W-1:8];
        end
        default: begin
          if (min_rate_offset) begin
            merged = merge(min_rate_word, write_data_i, write_mask_i);
            pending_next.min_rate[min_rate_channel] = merged[RATE_W-1:0];
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= RESET_CONFIG;
    else if (write_i) pending_q <= pending_next;
  end

  // allowances of 0 and above the share read back as written but apply as 1 and the share
  function automatic logic [CREDIT_W-1:0] allowance(input logic [CREDIT_W-1:0] written,
                                                    input logic [CREDIT_W-1:0] limit);
    if (written == '0) return CREDIT_W'(1);
    if (written > limit) return limit;
    return written;
  endfunction

  host_config_t commit_config;

  always_comb begin
    commit_config               = pending_q;
    commit_config.read_credits  = allowance(pending_q.read_credits, CREDIT_W'(READ_SHARE));
    commit_config.write_credits = allowance(pending_q.write_credits, CREDIT_W'(WRITE_SHARE));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= RESET_CONFIG;
    else if (commit_i) active_q <= commit_config;
  end

  assign config_o = active_q;

  // restart pulse
  logic restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_q <= 1'b0;
    else restart_q <= write_i && (offset_i == HREG_CTRL[5:0]) && write_mask_i[0] && write_data_i[0];
  end

  assign restart_o = restart_q;

  // first error
  // an error reported in the cycle of the clearing write is kept, because it came after the
  // errors the write acknowledges
  logic               error_valid_q;
  error_e             error_code_q;
  logic   [TAG_W-1:0] error_tag_q;
  logic               error_clear;
  logic               error_capture;

  assign error_clear   = write_i && (offset_i == HREG_ERR_LOG[5:0]);
  assign error_capture = event_i.error && (!error_valid_q || error_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
      error_code_q  <= ERR_NONE;
      error_tag_q   <= '0;
    end else if (error_capture) begin
      error_valid_q <= 1'b1;
      error_code_q  <= event_i.error_code;
      error_tag_q   <= event_i.error_tag;
    end else if (error_clear) begin
      error_valid_q <= 1'b0;
      error_code_q  <= ERR_NONE;
      error_tag_q   <= '0;
    end
  end

  // counters
  logic [APB_DATA_W-1:0] request_count;
  logic [APB_DATA_W-1:0] response_count;
  logic [APB_DATA_W-1:0] error_count;

  edg_counter #(
      .WIDTH      (APB_DATA_W),
      .INCREMENT_W(1),
      .SATURATE   (1'b0)
  ) u_request_counter (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable_i   (request_i),
      .increment_i(1'b1),
      .count_o    (request_count)
  );

  edg_counter #(
      .WIDTH      (APB_DATA_W),
      .INCREMENT_W(1),
      .SATURATE   (1'b0)
  ) u_response_counter (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable_i   (event_i.response),
      .increment_i(1'b1),
      .count_o    (response_count)
  );

  edg_counter #(
      .WIDTH      (APB_DATA_W),
      .INCREMENT_W(1),
      .SATURATE   (1'b0)
  ) u_error_counter (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable_i   (event_i.error),
      .increment_i(1'b1),
      .count_o    (error_count)
  );

  // read
  always_comb begin
    read_data_o   = '0;
    read_mapped_o = 1'b1;
    unique case (offset_i)
      HREG_CTRL[5:0]:      read_data_o = '0;
      HREG_WEIGHT[5:0]:    read_data_o = weight_word;
      HREG_MAX_RATE[5:0]:  read_data_o = max_rate_word;
      HREG_MAX_DEPTH[5:0]: read_data_o = max_depth_word;
      HREG_MIN_DEPTH[5:0]: read_data_o = min_depth_word;
      HREG_TRACKER[5:0]:   read_data_o = tracker_word;
      HREG_CREDITS[5:0]:   read_data_o = credits_word;
      HREG_STATUS[5:0]: begin
        read_data_o = {
          15'd0,
          state_i.outstanding,
          state_i.cause,
          1'b0,
          state_i.clearing,
          state_i.active,
          state_i.fatal
        };
      end
      HREG_ERR_LOG[5:0]:   read_data_o = {16'd0, error_tag_q, 4'd0, error_code_q, error_valid_q};
      HREG_REQ_COUNT[5:0]: read_data_o = request_count;
      HREG_RSP_COUNT[5:0]: read_data_o = response_count;
      HREG_ERR_COUNT[5:0]: read_data_o = error_count;
      default: begin
        read_mapped_o = min_rate_offset;
        read_data_o   = min_rate_offset ? min_rate_word : '0;
      end
    endcase
  end

endmodule
