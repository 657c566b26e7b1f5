module edg_extent_reverse
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 8,
    localparam int unsigned ADDR_W    = $clog2(REVERSE_WORDS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear_i,
    input  logic           [       ADDR_W-1:0] clear_address_i,
    input  logic                               read_i,
    input  logic                               write_i,
    input  logic           [POOL_EXTENT_W-1:0] pool_extent_i,
    input  reverse_entry_t                     write_entry_i,
    input  logic           [    NUM_HOSTS-1:0] write_owners_i,
    output reverse_entry_t                     entry_o,
    output logic           [    NUM_HOSTS-1:0] owners_o
);

  // the add's owner set is kept beside the entry, so a release is checked without other maps
  typedef struct packed {
    reverse_entry_t       entry;
    logic [NUM_HOSTS-1:0] owners;
  } stored_entry_t;

  typedef stored_entry_t [1:0] stored_word_t;

  localparam int unsigned WORD_W = $bits(stored_word_t);

  logic                      read_q;
  logic                      half_q;
  logic         [WORD_W-1:0] read_data;
  stored_word_t              word_q;
  stored_word_t              write_word;

  logic                      ram_enable;
  logic                      ram_write;
  logic         [ADDR_W-1:0] ram_address;
  logic         [WORD_W-1:0] ram_write_data;

  // word of the last read, kept for the write that follows it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= 1'b0;
    else read_q <= read_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_q <= 1'b0;
    else if (read_i) half_q <= pool_extent_i[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (read_q) begin
      word_q <= stored_word_t'(read_data);
    end
  end

  assign entry_o  = word_q[half_q].entry;
  assign owners_o = word_q[half_q].owners;

  // the other half is written back as read
  always_comb begin
    write_word                          = word_q;
    write_word[pool_extent_i[0]].entry  = write_entry_i;
    write_word[pool_extent_i[0]].owners = write_owners_i;
  end

  always_comb begin
    ram_enable     = read_i || write_i;
    ram_write      = write_i;
    ram_address    = pool_extent_i[POOL_EXTENT_W-1:1];
    ram_write_data = WORD_W'(write_word);
    if (clear_i) begin
      ram_enable     = 1'b1;
      ram_write      = 1'b1;
      ram_address    = clear_address_i;
      ram_write_data = '0;
    end
  end

  edg_ram_1rw #(
      .WIDTH(WORD_W),
      .DEPTH(REVERSE_WORDS)
  ) u_reverse (
      .clk         (clk),
      .enable_i    (ram_enable),
      .write_i     (ram_write),
      .address_i   (ram_address),
      .write_data_i(ram_write_data),
      .read_data_o (read_data)
  );

endmodule
