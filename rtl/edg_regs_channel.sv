module edg_regs_channel
  import edg_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic           [           4:0] offset_i,
    output logic           [APB_DATA_W-1:0] read_data_o,
    output logic                            read_mapped_o,
    input  channel_event_t                  event_i
);

  localparam logic [APB_DATA_W-1:0] COUNT_ONE = APB_DATA_W'(1);

  logic [APB_DATA_W-1:0] grant_count_q;
  logic [APB_DATA_W-1:0] read_count_q;
  logic [APB_DATA_W-1:0] write_count_q;
  logic [APB_DATA_W-1:0] mem_error_count_q;
  logic [APB_DATA_W-1:0] poison_count_q;

  // counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_count_q <= '0;
    else if (event_i.grant) grant_count_q <= grant_count_q + COUNT_ONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_count_q <= '0;
    else if (event_i.read_beat) read_count_q <= read_count_q + COUNT_ONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_count_q <= '0;
    else if (event_i.write_beat) write_count_q <= write_count_q + COUNT_ONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_error_count_q <= '0;
    else if (event_i.mem_error) mem_error_count_q <= mem_error_count_q + COUNT_ONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) poison_count_q <= '0;
    else if (event_i.poison) poison_count_q <= poison_count_q + COUNT_ONE;
  end

  // read
  always_comb begin
    read_data_o   = '0;
    read_mapped_o = 1'b1;
    unique case (offset_i)
      CREG_GRANTS[4:0]:     read_data_o = grant_count_q;
      CREG_READS[4:0]:      read_data_o = read_count_q;
      CREG_WRITES[4:0]:     read_data_o = write_count_q;
      CREG_MEM_ERRORS[4:0]: read_data_o = mem_error_count_q;
      CREG_POISON[4:0]:     read_data_o = poison_count_q;
      default:              read_mapped_o = 1'b0;
    endcase
  end

endmodule
