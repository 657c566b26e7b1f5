module edg_ingress_bank
  import edg_pkg::*;
#(
    parameter bit COHERENT = 1'b1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     write_i,
    input  wdata_t                   write_data_i,
    output logic   [DATA_SLOT_W-1:0] write_slot_o,
    input  logic                     owner_write_i,
    input  logic                     owner_write_slot_i,
    input  wdata_t                   owner_write_data_i,
    input  logic                     read_i,
    input  logic                     read_owner_i,
    input  logic   [DATA_SLOT_W-1:0] read_slot_i,
    output wdata_t                   read_data_o,
    output logic   [   CREDIT_W-1:0] slots_used_o
);

  localparam int unsigned OWNER_SLOT_W = (OWNER_SLOTS > 1) ? $clog2(OWNER_SLOTS) : 1;

  logic   [ DATA_SLOTS-1:0] slot_free_q;
  logic   [ DATA_SLOTS-1:0] slot_take;
  logic   [ DATA_SLOTS-1:0] slot_give;
  logic   [DATA_SLOT_W-1:0] free_slot;
  logic   [   CREDIT_W-1:0] slots_used_q;
  logic                     data_read;
  logic                     owner_read;
  logic                     read_valid_q;
  logic                     read_owner_q;
  wdata_t                   ram_read_data;
  wdata_t                   owner_read_data;
  wdata_t                   read_data_q;

  // lowest free slot
  always_comb begin
    free_slot = '0;
    for (int unsigned step = 0; step < DATA_SLOTS; step++) begin
      if (slot_free_q[DATA_SLOTS-1-step]) free_slot = DATA_SLOT_W'(DATA_SLOTS - 1 - step);
    end
  end

  // owner slots sit outside the free list and the credit rule
  assign data_read  = read_i && !(COHERENT && read_owner_i);
  assign owner_read = read_i && COHERENT && read_owner_i;

  assign slot_take  = write_i ? (DATA_SLOTS'(1) << free_slot) : '0;
  assign slot_give  = data_read ? (DATA_SLOTS'(1) << read_slot_i) : '0;

  // free list, a slot returns in its read cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q <= '1;
    end else if (write_i || data_read) begin
      slot_free_q <= (slot_free_q | slot_give) & ~slot_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used_q <= '0;
    end else if (write_i != data_read) begin
      slots_used_q <= write_i ? slots_used_q + 1'b1 : slots_used_q - 1'b1;
    end
  end

  assign write_slot_o = free_slot;
  assign slots_used_o = slots_used_q;

  edg_ram_1r1w #(
      .WIDTH($bits(wdata_t)),
      .DEPTH(DATA_SLOTS)
  ) u_ram (
      .clk            (clk),
      .write_i        (write_i),
      .write_address_i(free_slot),
      .write_data_i   (write_data_i),
      .read_i         (data_read),
      .read_address_i (read_slot_i),
      .read_data_o    (ram_read_data)
  );

  // Owner slots have a write port of their own, because an answer's data arrives at I1 while a
  // request of the same host may be writing its data slot at I4. The two slots are flops, read in
  // the cycle after the request through the registered slot number, because the slot bit of the
  // request also drives the data slots' address and arrives too late for a select over the line.
  // No slot is written in the cycle of its read, so the later read returns the same line.
  if (COHERENT) begin : g_owner
    wdata_t owner_line_q[OWNER_SLOTS];
    logic [OWNER_SLOT_W-1:0] owner_slot_q;

    always_ff @(posedge clk) begin
      if (owner_write_i) owner_line_q[OWNER_SLOT_W'(owner_write_slot_i)] <= owner_write_data_i;
      if (owner_read) owner_slot_q <= OWNER_SLOT_W'(read_slot_i[0]);
    end

    assign owner_read_data = owner_line_q[owner_slot_q];
  end else begin : g_no_owner
    logic unused_owner_write;

    assign unused_owner_write = ^{owner_write_i, owner_write_slot_i, owner_write_data_i};
    assign owner_read_data    = '0;
  end

  // output register, data two cycles after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_owner_q <= 1'b0;
    end else begin
      read_valid_q <= read_i;
      read_owner_q <= owner_read;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) read_data_q <= read_owner_q ? owner_read_data : ram_read_data;
  end

  assign read_data_o = read_data_q;

endmodule
