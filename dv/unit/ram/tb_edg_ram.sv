module tb_edg_ram;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checks = 0;

  // one read-write port, as an extent map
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

  // one read-write port, as the small build's trace ring
  localparam int unsigned RING_WIDTH = 513;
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

  // one read-write port, half of a deeper macro
  localparam int unsigned STRIP_WIDTH = 256;
  localparam int unsigned STRIP_DEPTH = 128;
  logic strip_enable;
  logic strip_write;
  logic [$clog2(STRIP_DEPTH)-1:0] strip_address;
  logic [STRIP_WIDTH-1:0] strip_write_data;
  logic [STRIP_WIDTH-1:0] strip_read_data;

  edg_ram_1rw #(
      .WIDTH(STRIP_WIDTH),
      .DEPTH(STRIP_DEPTH)
  ) u_strip (
      .clk         (clk),
      .enable_i    (strip_enable),
      .write_i     (strip_write),
      .address_i   (strip_address),
      .write_data_i(strip_write_data),
      .read_data_o (strip_read_data)
  );

  // one read-write port, two columns of the shortest macro
  localparam int unsigned WIDE_WIDTH = 512;
  localparam int unsigned WIDE_DEPTH = 64;
  logic wide_enable;
  logic wide_write;
  logic [$clog2(WIDE_DEPTH)-1:0] wide_address;
  logic [WIDE_WIDTH-1:0] wide_write_data;
  logic [WIDE_WIDTH-1:0] wide_read_data;

  edg_ram_1rw #(
      .WIDTH(WIDE_WIDTH),
      .DEPTH(WIDE_DEPTH)
  ) u_wide (
      .clk         (clk),
      .enable_i    (wide_enable),
      .write_i     (wide_write),
      .address_i   (wide_address),
      .write_data_i(wide_write_data),
      .read_data_o (wide_read_data)
  );

  // one read-write port, two columns of the deepest macro
  localparam int unsigned DEEP_WIDTH = 78;
  localparam int unsigned DEEP_DEPTH = 2048;
  logic deep_enable;
  logic deep_write;
  logic [$clog2(DEEP_DEPTH)-1:0] deep_address;
  logic [DEEP_WIDTH-1:0] deep_write_data;
  logic [DEEP_WIDTH-1:0] deep_read_data;

  edg_ram_1rw #(
      .WIDTH(DEEP_WIDTH),
      .DEPTH(DEEP_DEPTH)
  ) u_deep (
      .clk         (clk),
      .enable_i    (deep_enable),
      .write_i     (deep_write),
      .address_i   (deep_address),
      .write_data_i(deep_write_data),
      .read_data_o (deep_read_data)
  );

  // one read and one write port, as the large build's read-data buffer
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

  // one read and one write port, as a write-data bank
  localparam int unsigned BANK_WIDTH = 577;
  localparam int unsigned BANK_DEPTH = 16;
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

  // one read and one write port, as the small build's read-data buffer
  localparam int unsigned TABLE_WIDTH = 513;
  localparam int unsigned TABLE_DEPTH = 64;
  logic table_write;
  logic [$clog2(TABLE_DEPTH)-1:0] table_write_address;
  logic [TABLE_WIDTH-1:0] table_write_data;
  logic table_read;
  logic [$clog2(TABLE_DEPTH)-1:0] table_read_address;
  logic [TABLE_WIDTH-1:0] table_read_data;

  edg_ram_1r1w #(
      .WIDTH(TABLE_WIDTH),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk            (clk),
      .write_i        (table_write),
      .write_address_i(table_write_address),
      .write_data_i   (table_write_data),
      .read_i         (table_read),
      .read_address_i (table_read_address),
      .read_data_o    (table_read_data)
  );

  function automatic logic [1023:0] random_wide();
    logic [1023:0] value;
    for (int word = 0; word < 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // reference contents, written only by the stimulus
  logic [MAP_WIDTH-1:0] map_reference[MAP_DEPTH];
  logic [RING_WIDTH-1:0] ring_reference[RING_DEPTH];
  logic [STRIP_WIDTH-1:0] strip_reference[STRIP_DEPTH];
  logic [WIDE_WIDTH-1:0] wide_reference[WIDE_DEPTH];
  logic [DEEP_WIDTH-1:0] deep_reference[DEEP_DEPTH];
  logic [BUFFER_WIDTH-1:0] buffer_reference[BUFFER_DEPTH];
  logic [BANK_WIDTH-1:0] bank_reference[BANK_DEPTH];
  logic [TABLE_WIDTH-1:0] table_reference[TABLE_DEPTH];
  bit map_known[MAP_DEPTH];
  bit ring_known[RING_DEPTH];
  bit strip_known[STRIP_DEPTH];
  bit wide_known[WIDE_DEPTH];
  bit deep_known[DEEP_DEPTH];
  bit buffer_known[BUFFER_DEPTH];
  bit bank_known[BANK_DEPTH];
  bit table_known[TABLE_DEPTH];

  task automatic compare(input string name, input logic [1023:0] seen,
                         input logic [1023:0] expected, input int unsigned width);
    logic [1023:0] mask;
    mask = (1024'(1) << width) - 1;
    checks++;
    if ((seen & mask) !== (expected & mask)) begin
      errors++;
      $error("%s: read %h, expected %h", name, seen & mask, expected & mask);
    end
  endtask

`ifdef EDG_ASAP7_MACROS
  // reference of the macro choice: least macro area, then fewest macros
  typedef struct {
    string       name;
    int unsigned depth;
    int unsigned width;
    longint      footprint;
  } shape_t;

  // footprints in square nm, the SIZE of each macro in the ASAP7 platform's LEF
  localparam int unsigned SINGLE_PORT_SHAPES = 4;
  localparam int unsigned DUAL_PORT_SHAPES = 2;
  shape_t single_port_shapes[SINGLE_PORT_SHAPES] = '{
      '{"fakeram7_64x256", 64, 256, 64'd33250 * 64'd46800},
      '{"fakeram7_256x256", 256, 256, 64'd33250 * 64'd84000},
      '{"fakeram7_2048x39", 2048, 39, 64'd20330 * 64'd166600},
      '{"fakeram7_256x32", 256, 32, 64'd8360 * 64'd42000}
  };
  shape_t dual_port_shapes[DUAL_PORT_SHAPES] = '{
      '{"fakeregfile_32x46", 32, 46, 64'd6080 * 64'd16800},
      '{"fakeregfile_64x64", 64, 64, 64'd8360 * 64'd28000}
  };
  int shape_uses[string];

  function automatic longint macros_of(input shape_t shape, input int unsigned depth,
                                       input int unsigned width);
    return longint'((depth + shape.depth - 1) / shape.depth) *
        longint'((width + shape.width - 1) / shape.width);
  endfunction

  function automatic shape_t expected_shape(input shape_t shapes[], input int unsigned depth,
                                            input int unsigned width);
    shape_t best;
    longint best_area;
    longint best_macros;
    best_area   = -1;
    best_macros = 0;
    foreach (shapes[i]) begin
      longint macros;
      longint area;
      macros = macros_of(shapes[i], depth, width);
      area   = macros * shapes[i].footprint;
      if ((best_area < 0) || (area < best_area) ||
          ((area == best_area) && (macros < best_macros))) begin
        best        = shapes[i];
        best_area   = area;
        best_macros = macros;
      end
    end
    return best;
  endfunction

  task automatic check_shape(input string name, input shape_t shapes[], input int unsigned depth,
                             input int unsigned width, input int unsigned macro_depth,
                             input int unsigned macro_width, input int unsigned rows,
                             input int unsigned columns);
    shape_t expected;
    longint expected_macros;
    longint macros;
    expected        = expected_shape(shapes, depth, width);
    expected_macros = macros_of(expected, depth, width);
    macros          = longint'(rows) * columns;
    checks++;
    shape_uses[expected.name]++;
    $display("%s: %0d x %0d bits on %0d x %0d of %0d x %0d, expected %0d of %s, %0d um2", name,
             depth, width, rows, columns, macro_depth, macro_width, expected_macros, expected.name,
             (expected_macros * expected.footprint) / 64'd1000000);
    if ((macro_depth != expected.depth) || (macro_width != expected.width) ||
        (macros != expected_macros)) begin
      errors++;
      $error("%s: %0d macros of %0d x %0d, expected %0d of %s", name, macros, macro_depth,
             macro_width, expected_macros, expected.name);
    end
  endtask

  initial begin
    check_shape("map", single_port_shapes, MAP_DEPTH, MAP_WIDTH, u_map.g_macro.u_macro.MACRO_DEPTH,
                u_map.g_macro.u_macro.MACRO_WIDTH, u_map.g_macro.u_macro.ROWS,
                u_map.g_macro.u_macro.COLUMNS);
    check_shape("ring", single_port_shapes, RING_DEPTH, RING_WIDTH,
                u_ring.g_macro.u_macro.MACRO_DEPTH, u_ring.g_macro.u_macro.MACRO_WIDTH,
                u_ring.g_macro.u_macro.ROWS, u_ring.g_macro.u_macro.COLUMNS);
    check_shape("strip", single_port_shapes, STRIP_DEPTH, STRIP_WIDTH,
                u_strip.g_macro.u_macro.MACRO_DEPTH, u_strip.g_macro.u_macro.MACRO_WIDTH,
                u_strip.g_macro.u_macro.ROWS, u_strip.g_macro.u_macro.COLUMNS);
    check_shape("wide", single_port_shapes, WIDE_DEPTH, WIDE_WIDTH,
                u_wide.g_macro.u_macro.MACRO_DEPTH, u_wide.g_macro.u_macro.MACRO_WIDTH,
                u_wide.g_macro.u_macro.ROWS, u_wide.g_macro.u_macro.COLUMNS);
    check_shape("deep", single_port_shapes, DEEP_DEPTH, DEEP_WIDTH,
                u_deep.g_macro.u_macro.MACRO_DEPTH, u_deep.g_macro.u_macro.MACRO_WIDTH,
                u_deep.g_macro.u_macro.ROWS, u_deep.g_macro.u_macro.COLUMNS);
    check_shape("buffer", dual_port_shapes, BUFFER_DEPTH, BUFFER_WIDTH,
                u_buffer.g_macro.u_macro.MACRO_DEPTH, u_buffer.g_macro.u_macro.MACRO_WIDTH,
                u_buffer.g_macro.u_macro.ROWS, u_buffer.g_macro.u_macro.COLUMNS);
    check_shape("bank", dual_port_shapes, BANK_DEPTH, BANK_WIDTH,
                u_bank.g_macro.u_macro.MACRO_DEPTH, u_bank.g_macro.u_macro.MACRO_WIDTH,
                u_bank.g_macro.u_macro.ROWS, u_bank.g_macro.u_macro.COLUMNS);
    check_shape("table", dual_port_shapes, TABLE_DEPTH, TABLE_WIDTH,
                u_table.g_macro.u_macro.MACRO_DEPTH, u_table.g_macro.u_macro.MACRO_WIDTH,
                u_table.g_macro.u_macro.ROWS, u_table.g_macro.u_macro.COLUMNS);

    // every model is read and written by some array
    foreach (single_port_shapes[i]) begin
      if (!shape_uses.exists(single_port_shapes[i].name)) begin
        errors++;
        $error("no array of the bench is placed on %s", single_port_shapes[i].name);
      end
    end
    foreach (dual_port_shapes[i]) begin
      if (!shape_uses.exists(dual_port_shapes[i].name)) begin
        errors++;
        $error("no array of the bench is placed on %s", dual_port_shapes[i].name);
      end
    end
  end
`endif

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    {map_enable, ring_enable, strip_enable, wide_enable, deep_enable} = '0;
    {buffer_write, buffer_read, bank_write, bank_read, table_write, table_read} = '0;

    for (int cycle = 0; cycle < 20000; cycle++) begin
      logic map_read_pending;
      logic ring_read_pending;
      logic strip_read_pending;
      logic wide_read_pending;
      logic deep_read_pending;
      logic buffer_read_pending;
      logic bank_read_pending;
      logic table_read_pending;
      int unsigned map_address_read;
      int unsigned ring_address_read;
      int unsigned strip_address_read;
      int unsigned wide_address_read;
      int unsigned deep_address_read;
      int unsigned buffer_address_read;
      int unsigned bank_address_read;
      int unsigned table_address_read;

      @(negedge clk);
      map_enable = $urandom_range(0, 1);
      map_write = (cycle < 4000) ? 1'b1 : $urandom_range(0, 1);
      map_address = $urandom_range(0, MAP_DEPTH - 1);
      map_write_data = $urandom;
      ring_enable = $urandom_range(0, 1);
      ring_write = (cycle < 1000) ? 1'b1 : $urandom_range(0, 1);
      ring_address = $urandom_range(0, RING_DEPTH - 1);
      ring_write_data = RING_WIDTH'(random_wide());
      strip_enable = $urandom_range(0, 1);
      strip_write = (cycle < 500) ? 1'b1 : $urandom_range(0, 1);
      strip_address = $urandom_range(0, STRIP_DEPTH - 1);
      strip_write_data = STRIP_WIDTH'(random_wide());
      wide_enable = $urandom_range(0, 1);
      wide_write = (cycle < 200) ? 1'b1 : $urandom_range(0, 1);
      wide_address = $urandom_range(0, WIDE_DEPTH - 1);
      wide_write_data = WIDE_WIDTH'(random_wide());
      deep_enable = $urandom_range(0, 1);
      deep_write = (cycle < 4000) ? 1'b1 : $urandom_range(0, 1);
      deep_address = $urandom_range(0, DEEP_DEPTH - 1);
      deep_write_data = DEEP_WIDTH'(random_wide());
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
      table_write = $urandom_range(0, 1);
      table_write_address = $urandom_range(0, TABLE_DEPTH - 1);
      table_write_data = TABLE_WIDTH'(random_wide());
      table_read = $urandom_range(0, 1);
      table_read_address = $urandom_range(0, TABLE_DEPTH - 1);

      map_read_pending = map_enable && !map_write && map_known[map_address];
      map_address_read = map_address;
      ring_read_pending = ring_enable && !ring_write && ring_known[ring_address];
      ring_address_read = ring_address;
      strip_read_pending = strip_enable && !strip_write && strip_known[strip_address];
      strip_address_read = strip_address;
      wide_read_pending = wide_enable && !wide_write && wide_known[wide_address];
      wide_address_read = wide_address;
      deep_read_pending = deep_enable && !deep_write && deep_known[deep_address];
      deep_address_read = deep_address;
      buffer_read_pending = buffer_read && buffer_known[buffer_read_address]
          && !(buffer_write && buffer_write_address == buffer_read_address);
      buffer_address_read = buffer_read_address;
      bank_read_pending = bank_read && bank_known[bank_read_address]
          && !(bank_write && bank_write_address == bank_read_address);
      bank_address_read = bank_read_address;
      table_read_pending = table_read && table_known[table_read_address]
          && !(table_write && table_write_address == table_read_address);
      table_address_read = table_read_address;

      @(posedge clk);
      if (map_enable && map_write) begin
        map_reference[map_address] = map_write_data;
        map_known[map_address] = 1'b1;
      end
      if (ring_enable && ring_write) begin
        ring_reference[ring_address] = ring_write_data;
        ring_known[ring_address] = 1'b1;
      end
      if (strip_enable && strip_write) begin
        strip_reference[strip_address] = strip_write_data;
        strip_known[strip_address] = 1'b1;
      end
      if (wide_enable && wide_write) begin
        wide_reference[wide_address] = wide_write_data;
        wide_known[wide_address] = 1'b1;
      end
      if (deep_enable && deep_write) begin
        deep_reference[deep_address] = deep_write_data;
        deep_known[deep_address] = 1'b1;
      end
      if (buffer_write) begin
        buffer_reference[buffer_write_address] = buffer_write_data;
        buffer_known[buffer_write_address] = 1'b1;
      end
      if (bank_write) begin
        bank_reference[bank_write_address] = bank_write_data;
        bank_known[bank_write_address] = 1'b1;
      end
      if (table_write) begin
        table_reference[table_write_address] = table_write_data;
        table_known[table_write_address] = 1'b1;
      end

      #1;
      if (map_read_pending)
        compare("map", 1024'(map_read_data), 1024'(map_reference[map_address_read]), MAP_WIDTH);
      if (ring_read_pending)
        compare("ring", 1024'(ring_read_data), 1024'(ring_reference[ring_address_read]),
                RING_WIDTH);
      if (strip_read_pending)
        compare("strip", 1024'(strip_read_data), 1024'(strip_reference[strip_address_read]),
                STRIP_WIDTH);
      if (wide_read_pending)
        compare("wide", 1024'(wide_read_data), 1024'(wide_reference[wide_address_read]),
                WIDE_WIDTH);
      if (deep_read_pending)
        compare("deep", 1024'(deep_read_data), 1024'(deep_reference[deep_address_read]),
                DEEP_WIDTH);
      if (buffer_read_pending)
        compare("buffer", 1024'(buffer_read_data), 1024'(buffer_reference[buffer_address_read]),
                BUFFER_WIDTH);
      if (bank_read_pending)
        compare("bank", 1024'(bank_read_data), 1024'(bank_reference[bank_address_read]),
                BANK_WIDTH);
      if (table_read_pending)
        compare("table", 1024'(table_read_data), 1024'(table_reference[table_address_read]),
                TABLE_WIDTH);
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
