module fv_free_list_sets (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [4:0] i_pop,
    input  logic [5:0] i_push,
    input  logic [5:0] i_push_id   [6],
    output logic [4:0] o_avail,
    output logic [7:0] o_id        [5],
    output logic [7:0] o_free_count[5]
);

  // every parameter set the data mover builds: read tags of one and two
  // pipes, landing slots and data write tags, output slots and record entries
  localparam int unsigned SETS = 5;
  localparam int unsigned COUNTS[SETS] = '{64, 32, 32, 48, 160};
  localparam int unsigned ID_WIDTHS[SETS] = '{6, 6, 6, 6, 8};
  localparam int unsigned BASES[SETS] = '{0, 0, 32, 0, 0};
  localparam int unsigned PUSH_PORTS[SETS] = '{1, 1, 1, 2, 1};
  localparam int unsigned FIRST_PUSH[SETS] = '{0, 1, 2, 3, 5};

  for (genvar s = 0; s < SETS; s++) begin : g_set
    localparam int unsigned ID_W = ID_WIDTHS[s];
    localparam int unsigned PUSHES = PUSH_PORTS[s];
    localparam int unsigned COUNT_W = $clog2(COUNTS[s] + 1);

    logic [   ID_W-1:0] push_id   [PUSHES];
    logic [   ID_W-1:0] id;
    logic [COUNT_W-1:0] free_count;

    for (genvar k = 0; k < PUSHES; k++) begin : g_push
      assign push_id[k] = ID_W'(i_push_id[FIRST_PUSH[s]+k]);
    end

    vb_dma_free_list #(
        .COUNT (COUNTS[s]),
        .ID_W  (ID_W),
        .BASE  (BASES[s]),
        .PUSHES(PUSHES)
    ) u_free_list (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .o_avail     (o_avail[s]),
        .o_id        (id),
        .i_pop       (i_pop[s]),
        .i_push      (i_push[FIRST_PUSH[s]+:PUSHES]),
        .i_push_id   (push_id),
        .o_free_count(free_count)
    );

    assign o_id[s] = 8'(id);
    assign o_free_count[s] = 8'(free_count);
  end

endmodule
