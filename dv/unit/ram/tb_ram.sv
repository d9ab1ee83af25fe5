// RAM wrapper unit test

module tb_ram;

  // Shapes under test, one in flops and the others on each macro shape
  localparam int CONFIGS = 5;
  localparam int DEPTHS[CONFIGS] = '{28, 28, 90, 60, 200};
  localparam int WIDTHS[CONFIGS] = '{143, 143, 46, 100, 64};
  localparam int ARRAY_BITS[CONFIGS] = '{28 * 143, 8 * 28 * 143, 90 * 46, 60 * 100, 200 * 64};
  localparam int CYCLES = 20000;

  logic clk;
  logic [CONFIGS-1:0] done;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    errors = 0;
  end

  for (genvar i = 0; i < CONFIGS; i++) begin : g_config
    localparam int DEPTH = DEPTHS[i];
    localparam int WIDTH = WIDTHS[i];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              write_enable;
    logic [ADDR_W-1:0] write_address;
    logic [ WIDTH-1:0] write_data;
    logic              read_enable;
    logic [ADDR_W-1:0] read_address;
    logic [ WIDTH-1:0] read_data;

    fl_ram_1r1w #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .ARRAY_BITS(ARRAY_BITS[i])
    ) dut (
        .clk            (clk),
        .i_write_enable (write_enable),
        .i_write_address(write_address),
        .i_write_data   (write_data),
        .i_read_enable  (read_enable),
        .i_read_address (read_address),
        .o_read_data    (read_data)
    );

    // Reference contents and the expected read data
    logic [WIDTH-1:0] model[DEPTH];
    logic written[DEPTH];
    logic [WIDTH-1:0] expected;
    logic expected_known;
    int checked;
    int forwarded;
    int held;
    logic read_last;

    initial begin
      for (int row = 0; row < DEPTH; row++) begin
        written[row] = 1'b0;
      end
      expected_known = 1'b0;
      checked = 0;
      forwarded = 0;
      held = 0;
      read_last = 1'b0;
      done[i] = 1'b0;
      write_enable = 1'b0;
      read_enable = 1'b0;
      write_address = '0;
      read_address = '0;
      write_data = '0;
    end

    // Update the reference at the edge
    always @(posedge clk) begin
      read_last <= read_enable;
      if (read_enable) begin
        if (write_enable && write_address == read_address) begin
          expected <= write_data;
          expected_known <= 1'b1;
        end else begin
          expected <= model[read_address];
          expected_known <= written[read_address];
        end
      end
      if (write_enable) begin
        model[write_address] <= write_data;
        written[write_address] <= 1'b1;
      end
    end

    // Compare, then drive the next request
    initial begin
      @(negedge clk);
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        if (expected_known) begin
          checked++;
          if (!read_last) begin
            held++;
          end
          if (read_data !== expected) begin
            errors++;
            if (errors < 10) begin
              $display("test-ram: FAIL: %0dx%0d cycle %0d read %h, expected %h", DEPTH, WIDTH,
                       cycle, read_data, expected);
            end
          end
        end
        write_enable = ($urandom_range(99) < 60);
        read_enable = ($urandom_range(99) < 70);
        write_address = ADDR_W'($urandom_range(DEPTH - 1));
        for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
          write_data = {write_data, 32'($urandom)};
        end
        read_address = ($urandom_range(99) < 25) ? write_address :
            ADDR_W'($urandom_range(DEPTH - 1));
        if (write_enable && read_enable && write_address == read_address) begin
          forwarded++;
        end
        @(negedge clk);
      end
      $display("test-ram: %0dx%0d in %0d-bit array: %0d reads checked, %0d held, %0d forwarded",
               DEPTH, WIDTH, ARRAY_BITS[i], checked, held, forwarded);
      if (checked < CYCLES / 4 || held == 0 || forwarded == 0) begin
        errors++;
        $display("test-ram: FAIL: %0dx%0d saw too few checked, held or forwarded reads", DEPTH,
                 WIDTH);
      end
      done[i] = 1'b1;
    end
  end

  // Finish when every shape has run
  initial begin
    wait (&done);
    if (errors == 0) begin
      $display("test-ram: PASS: %0d shapes", CONFIGS);
    end else begin
      $display("test-ram: FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
