// One configuration of the single-port RAM wrapper against a reference array

module msh_ram_sp_tb_unit #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    parameter int MACRO_DEPTH = 0,
    parameter int MACRO_WIDTH = 0,
    parameter int RANDOM_OPERATIONS = 20000,
    parameter string NAME = "ram"
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checked,
    output bit   tiling_checked,
    output int   tiling_errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  bit                read_pending;
  bit                read_known;
  bit                hold_known;
  logic [ WIDTH-1:0] read_expected;
  logic [ WIDTH-1:0] hold_value;

  msh_ram_sp #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .MACRO_DEPTH(MACRO_DEPTH),
      .MACRO_WIDTH(MACRO_WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
    return word;
  endfunction

  // Addresses near bank edges and the top are drawn more often
  function automatic int random_address();
    int edge_address;
    case ($urandom_range(
        0, 3
    ))
      0: begin
        edge_address = (MACRO_DEPTH > 0) ? MACRO_DEPTH : 256;
        edge_address =
            edge_address * $urandom_range(0, DEPTH / edge_address) + $urandom_range(0, 3) - 2;
        if (edge_address < 0) edge_address = 0;
        if (edge_address >= DEPTH) edge_address = DEPTH - 1;
        return edge_address;
      end
      1: return DEPTH - 1 - $urandom_range(0, 3);
      default: return $urandom_range(0, DEPTH - 1);
    endcase
  endfunction

  task automatic idle();
    en    = 1'b0;
    we    = 1'($urandom);
    addr  = ADDR_W'($urandom_range(0, DEPTH - 1));
    wdata = random_word();
  endtask

  task automatic access (input bit write, input int address);
    en    = 1'b1;
    we    = write;
    addr  = ADDR_W'(address);
    wdata = random_word();
  endtask

  // Stimulus on the falling edge: a full write sweep, reads up and down, then random traffic
  initial begin
    done = 1'b0;
    idle();
    repeat (2) @(negedge clk);
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      access (1'b1, address);
    end
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      access (1'b0, address);
    end
    for (int address = DEPTH - 1; address >= 0; address--) begin
      @(negedge clk);
      if ($urandom_range(0, 3) == 0) idle();
      else access (1'b0, address);
    end
    for (int operation = 0; operation < RANDOM_OPERATIONS; operation++) begin
      @(negedge clk);
      case ($urandom_range(
          0, 5
      ))
        0: idle();
        1, 2: access (1'b1, random_address());
        default: access (1'b0, random_address());
      endcase
    end
    @(negedge clk);
    idle();
    repeat (3) @(negedge clk);
    $display("%s: %0d reads checked, %0d errors", NAME, checked, errors);
    done = 1'b1;
  end

  // The macro tiling the wrapper chose, against the one the specification's rule gives for this
  // depth and width (read from the model's list; a configuration missing from it fails)
  initial begin
    string directory;
    int fd;
    int depth, width, macro_depth, macro_width, tile_depth, tile_width;
    int chosen_depth, chosen_width;
    tiling_checked = 1'b0;
    tiling_errors  = 0;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    fd = $fopen({directory, "/ram_tiling.txt"}, "r");
    if (fd == 0) $fatal(1, "%s: cannot open the expected tilings in %s", NAME, directory);
    while ($fscanf(
        fd, "%d %d %d %d %d %d", depth, width, macro_depth, macro_width, tile_depth, tile_width
    ) == 6) begin
      if (depth == DEPTH && width == WIDTH && macro_depth == MACRO_DEPTH
          && macro_width == MACRO_WIDTH) begin
        // Flop arrays have no tiling: 0 x 0
        chosen_depth = u_dut.USE_FLOPS ? 0 : u_dut.TILE_DEPTH;
        chosen_width = u_dut.USE_FLOPS ? 0 : u_dut.TILE_WIDTH;
        $display("%s: tiling %0d x (%0d x %0d), expected %0d x (%0d x %0d)", NAME, tiling_count(
                 chosen_depth, chosen_width), chosen_depth, chosen_width, tiling_count(
                 tile_depth, tile_width), tile_depth, tile_width);
        if (chosen_depth != tile_depth || chosen_width != tile_width) begin
          $error("%s: tiled with %0d x %0d macros, the rule gives %0d x %0d", NAME, chosen_depth,
                 chosen_width, tile_depth, tile_width);
          tiling_errors++;
        end
        tiling_checked = 1'b1;
      end
    end
    $fclose(fd);
    if (!tiling_checked) $fatal(1, "%s: no expected tiling for this configuration", NAME);
  end

  function automatic int tiling_count(input int tile_depth, input int tile_width);
    if (tile_depth == 0) return 0;
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  initial begin
    errors       = 0;
    checked      = 0;
    read_pending = 1'b0;
    hold_known   = 1'b0;
    for (int address = 0; address < DEPTH; address++) written[address] = 1'b0;
  end

  // Read data one clock after a read, held until the next read
  always @(posedge clk) begin
    if (read_pending) begin
      if (read_known) begin
        checked++;
        if (rdata !== read_expected) begin
          if (errors < 10) $error("%s: read gave %h, expected %h", NAME, rdata, read_expected);
          errors++;
        end
      end
      hold_known = read_known;
      hold_value = rdata;
    end else if (hold_known && rdata !== hold_value) begin
      if (errors < 10) $error("%s: read data changed to %h without a read", NAME, rdata);
      errors++;
    end

    read_pending = en && !we;
    if (en && !we) begin
      read_known    = written[addr];
      read_expected = model[addr];
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end
  end

endmodule
