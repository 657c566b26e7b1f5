module tb_edg_ram;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checks = 0;

  // one read-write port, deep and narrow
  localparam int unsigned MAP_WIDTH = 32;
  localparam int unsigned MAP_DEPTH = 2048;
  logic map_enable;
  logic map_write;
  logic [$clog2(MAP_DEPTH)-1:0] map_address;
  logic [MAP_WIDTH-1:0] map_write_data;
  logic [MAP_WIDTH-1:0] map_read_data;

  edg_ram_1rw #(
      .WIDTH(MAP_WIDTH),
      .DEPTH(MAP_DEPTH)
  ) u_map (
      .clk         (clk),
      .enable_i    (map_enable),
      .write_i     (map_write),
      .address_i   (map_address),
      .write_data_i(map_write_data),
      .read_data_o (map_read_data)
  );

  // one read-write port, wide
  localparam int unsigned RING_WIDTH = 512;
  localparam int unsigned RING_DEPTH = 512;
  logic ring_enable;
  logic ring_write;
  logic [$clog2(RING_DEPTH)-1:0] ring_address;
  logic [RING_WIDTH-1:0] ring_write_data;
  logic [RING_WIDTH-1:0] ring_read_data;

  edg_ram_1rw #(
      .WIDTH(RING_WIDTH),
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .clk         (clk),
      .enable_i    (ring_enable),
      .write_i     (ring_write),
      .address_i   (ring_address),
      .write_data_i(ring_write_data),
      .read_data_o (ring_read_data)
  );

  // one read and one write port, as the read-data buffer and the write-data banks
  localparam int unsigned BUFFER_WIDTH = 513;
  localparam int unsigned BUFFER_DEPTH = 192;
  logic buffer_write;
  logic [$clog2(BUFFER_DEPTH)-1:0] buffer_write_address;
  logic [BUFFER_WIDTH-1:0] buffer_write_data;
  logic buffer_read;
  logic [$clog2(BUFFER_DEPTH)-1:0] buffer_read_address;
  logic [BUFFER_WIDTH-1:0] buffer_read_data;

  edg_ram_1r1w #(
      .WIDTH(BUFFER_WIDTH),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk            (clk),
      .write_i        (buffer_write),
      .write_address_i(buffer_write_address),
      .write_data_i   (buffer_write_data),
      .read_i         (buffer_read),
      .read_address_i (buffer_read_address),
      .read_data_o    (buffer_read_data)
  );

  localparam int unsigned BANK_WIDTH = 577;
  localparam int unsigned BANK_DEPTH = 8;
  logic bank_write;
  logic [$clog2(BANK_DEPTH)-1:0] bank_write_address;
  logic [BANK_WIDTH-1:0] bank_write_data;
  logic bank_read;
  logic [$clog2(BANK_DEPTH)-1:0] bank_read_address;
  logic [BANK_WIDTH-1:0] bank_read_data;

  edg_ram_1r1w #(
      .WIDTH(BANK_WIDTH),
      .DEPTH(BANK_DEPTH)
  ) u_bank (
      .clk            (clk),
      .write_i        (bank_write),
      .write_address_i(bank_write_address),
      .write_data_i   (bank_write_data),
      .read_i         (bank_read),
      .read_address_i (bank_read_address),
      .read_data_o    (bank_read_data)
  );

  function automatic logic [1023:0] random_wide();
    logic [1023:0] value;
    for (int word = 0; word < 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // reference contents, written only by the stimulus
  logic [MAP_WIDTH-1:0] map_reference[MAP_DEPTH];
  logic [RING_WIDTH-1:0] ring_reference[RING_DEPTH];
  logic [BUFFER_WIDTH-1:0] buffer_reference[BUFFER_DEPTH];
  logic [BANK_WIDTH-1:0] bank_reference[BANK_DEPTH];
  bit map_known[MAP_DEPTH];
  bit ring_known[RING_DEPTH];
  bit buffer_known[BUFFER_DEPTH];
  bit bank_known[BANK_DEPTH];

  task automatic compare(input string name, input logic [1023:0] seen, input logic [1023:0] expected,
                         input int unsigned width);
    logic [1023:0] mask;
    mask = (1024'(1) << width) - 1;
    checks++;
    if ((seen & mask) !== (expected & mask)) begin
      errors++;
      $error("%s: read %h, expected %h", name, seen & mask, expected & mask);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    {map_enable, ring_enable, buffer_write, buffer_read, bank_write, bank_read} = '0;

    for (int cycle = 0; cycle < 20000; cycle++) begin
      logic map_read_pending;
      logic ring_read_pending;
      logic buffer_read_pending;
      logic bank_read_pending;
      int unsigned map_read_address;
      int unsigned ring_read_address;
      int unsigned buffer_address_read;
      int unsigned bank_address_read;

      @(negedge clk);
      map_enable = $urandom_range(0, 1);
      map_write = (cycle < 4000) ? 1'b1 : $urandom_range(0, 1);
      map_address = $urandom_range(0, MAP_DEPTH - 1);
      map_write_data = $urandom;
      ring_enable = $urandom_range(0, 1);
      ring_write = (cycle < 1000) ? 1'b1 : $urandom_range(0, 1);
      ring_address = $urandom_range(0, RING_DEPTH - 1);
      ring_write_data = RING_WIDTH'(random_wide());
      buffer_write = $urandom_range(0, 1);
      buffer_write_address = $urandom_range(0, BUFFER_DEPTH - 1);
      buffer_write_data = BUFFER_WIDTH'(random_wide());
      buffer_read = $urandom_range(0, 1);
      buffer_read_address = $urandom_range(0, BUFFER_DEPTH - 1);
      bank_write = $urandom_range(0, 1);
      bank_write_address = $urandom_range(0, BANK_DEPTH - 1);
      bank_write_data = BANK_WIDTH'(random_wide());
      bank_read = $urandom_range(0, 1);
      bank_read_address = $urandom_range(0, BANK_DEPTH - 1);

      map_read_pending = map_enable && !map_write && map_known[map_address];
      map_read_address = map_address;
      ring_read_pending = ring_enable && !ring_write && ring_known[ring_address];
      ring_read_address = ring_address;
      buffer_read_pending = buffer_read && buffer_known[buffer_read_address]
          && !(buffer_write && buffer_write_address == buffer_read_address);
      buffer_address_read = buffer_read_address;
      bank_read_pending = bank_read && bank_known[bank_read_address]
          && !(bank_write && bank_write_address == bank_read_address);
      bank_address_read = bank_read_address;

      @(posedge clk);
      if (map_enable && map_write) begin
        map_reference[map_address] = map_write_data;
        map_known[map_address] = 1'b1;
      end
      if (ring_enable && ring_write) begin
        ring_reference[ring_address] = ring_write_data;
        ring_known[ring_address] = 1'b1;
      end
      if (buffer_write) begin
        buffer_reference[buffer_write_address] = buffer_write_data;
        buffer_known[buffer_write_address] = 1'b1;
      end
      if (bank_write) begin
        bank_reference[bank_write_address] = bank_write_data;
        bank_known[bank_write_address] = 1'b1;
      end

      #1;
      if (map_read_pending)
        compare("map", 1024'(map_read_data), 1024'(map_reference[map_read_address]), MAP_WIDTH);
      if (ring_read_pending)
        compare("ring", 1024'(ring_read_data), 1024'(ring_reference[ring_read_address]), RING_WIDTH);
      if (buffer_read_pending)
        compare("buffer", 1024'(buffer_read_data), 1024'(buffer_reference[buffer_address_read]),
                BUFFER_WIDTH);
      if (bank_read_pending)
        compare("bank", 1024'(bank_read_data), 1024'(bank_reference[bank_address_read]), BANK_WIDTH);
    end

    if (checks < 10000) begin
      errors++;
      $error("only %0d reads were compared", checks);
    end
    $display("ram wrappers: %0d reads compared", checks);
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
