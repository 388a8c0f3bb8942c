module vb_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata,
    input  logic                  i_re,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS
  localparam int FLOP_BITS = 4096;

  // macro shapes, footprint with the 2 um placement halo in 0.001 um2
  localparam int MACRO_COUNT = 3;
  localparam int MACRO_DEPTHS[MACRO_COUNT] = '{128, 64, 32};
  localparam int MACRO_WIDTHS[MACRO_COUNT] = '{64, 64, 46};
  localparam longint MACRO_AREAS[MACRO_COUNT] = '{464736, 395520, 209664};

  // pick_macro runs at elaboration only, so it has no run-time coverage
  /* verilator coverage_off */
  function automatic int pick_macro();
    int best;
    int best_tiles;
    longint best_area;
    int tiles;
    longint area;
    best = 0;
    best_tiles = 0;
    best_area = 0;
    for (int m = 0; m < MACRO_COUNT; m++) begin
      tiles = ((DEPTH + MACRO_DEPTHS[m] - 1) / MACRO_DEPTHS[m]) *
          ((WIDTH + MACRO_WIDTHS[m] - 1) / MACRO_WIDTHS[m]);
      area = longint'(tiles) * MACRO_AREAS[m];
      if (m == 0 || area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = m;
        best_tiles = tiles;
        best_area = area;
      end
    end
    return best;
  endfunction
  /* verilator coverage_on */

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    localparam int MACRO = pick_macro();
    localparam int MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] tile_waddr;
    logic [MACRO_ADDR_WIDTH-1:0] tile_raddr;
    logic [       ROW_WIDTH-1:0] write_row;
    logic [       ROW_WIDTH-1:0] read_row;
    logic [     TILED_WIDTH-1:0] tile_wdata;
    logic [     TILED_WIDTH-1:0] row_rdata  [ROWS];

    // address split
    if (ROWS > 1) begin : g_split
      assign tile_waddr = i_waddr[MACRO_ADDR_WIDTH-1:0];
      assign tile_raddr = i_raddr[MACRO_ADDR_WIDTH-1:0];
      assign write_row  = i_waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign read_row   = i_raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else begin : g_single
      assign tile_waddr = MACRO_ADDR_WIDTH'(i_waddr);
      assign tile_raddr = MACRO_ADDR_WIDTH'(i_raddr);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    assign tile_wdata = TILED_WIDTH'(i_wdata);

    // tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_write;
      logic tile_read;

      assign tile_write = i_we && (write_row == ROW_WIDTH'(r));
      assign tile_read  = i_re && (read_row == ROW_WIDTH'(r));

      // wmask_in bits are per-bit write enables, held all high since the
      // wrapper has no write mask
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (tile_write),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (tile_read),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (tile_write),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (tile_read),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (i_clk),
              .wen_in   (tile_write),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (tile_read),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // read row select
    if (ROWS > 1) begin : g_row_select
      logic [ROW_WIDTH-1:0] read_row_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          read_row_r <= read_row;
        end
      end

      assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];
    end else begin : g_row_direct
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // A read of the address written in the same cycle returns the old data.
  // Users that need the new data bypass it themselves.
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

`ifdef VB_RAM_RANDOM_INIT
  initial begin : random_fill
    longint unsigned state;
    longint unsigned random;
    logic [WIDTH-1:0] word;
    state = vb_ram_init_pkg::init_seed($sformatf("%m"));
    word  = '0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int b = 0; b < WIDTH; b += 64) begin
        random = vb_ram_init_pkg::next_random(state);
        word   = WIDTH'({word, random});
      end
      mem_r[i] = word;
    end
  end
`endif
`endif

`ifndef SYNTHESIS
  // A 4-state simulator sees X before the user's reset, so only a change from
  // known to unknown is flagged on the enables.
  a_enables_known :
  assert property (@(posedge i_clk) $isunknown($past({i_we, i_re})) || !$isunknown({i_we, i_re}));
  a_write_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));
  a_read_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));
  a_write_range :
  assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH);
  a_read_range :
  assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < DEPTH);
`endif

endmodule
