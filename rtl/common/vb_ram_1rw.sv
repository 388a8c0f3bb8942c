module vb_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS
  localparam int FLOP_BITS = 4096;

  // macro shapes, footprint with the 2 um placement halo in 0.001 um2
  localparam int MACRO_COUNT = 5;
  localparam int MACRO_DEPTHS[MACRO_COUNT] = '{256, 64, 256, 128, 2048};
  localparam int MACRO_WIDTHS[MACRO_COUNT] = '{256, 256, 32, 64, 39};
  localparam longint MACRO_AREAS[MACRO_COUNT] = '{3278000, 1892300, 568560, 530432, 4150698};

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
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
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

    logic [MACRO_ADDR_WIDTH-1:0] tile_addr;
    logic [       ROW_WIDTH-1:0] row;
    logic [     TILED_WIDTH-1:0] tile_wdata;
    logic [     TILED_WIDTH-1:0] row_rdata  [ROWS];

    // address split
    if (ROWS > 1) begin : g_split
      assign tile_addr = i_addr[MACRO_ADDR_WIDTH-1:0];
      assign row = i_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else begin : g_single
      assign tile_addr = MACRO_ADDR_WIDTH'(i_addr);
      assign row = '0;
    end

    assign tile_wdata = TILED_WIDTH'(i_wdata);

    // tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_enable;

      assign tile_enable = i_en && (row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_enable),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_enable),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_enable),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == 3) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_enable),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_enable),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // read row select
    if (ROWS > 1) begin : g_row_select
      logic [ROW_WIDTH-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_r <= row;
        end
      end

      assign o_rdata = row_rdata[row_r][WIDTH-1:0];
    end else begin : g_row_direct
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      // Read data holds while i_en is low but is undefined after a write,
      // because the macros also read during a write.
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
        rdata_r <= 'x;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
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
  // known to unknown is flagged on the enable.
  a_enable_known :
  assert property (@(posedge i_clk) $isunknown($past(i_en)) || !$isunknown(i_en));
  a_control_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
  a_address_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);
`endif

endmodule
