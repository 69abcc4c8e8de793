// ============================================================================
// mbp_ram_sp.sv  Single-port RAM wrapper over ASAP7 macros
// ============================================================================

// Read data is valid in the cycle after a read. A write leaves rdata_o
// unchanged. Arrays of up to 4,096 bits are built from flops; larger ones
// are tiled from fakeram7_256x32 (32 bits, up to 1,024 words),
// fakeram7_2048x39 (32 bits, deeper) or fakeram_512x8 (8 bits).
module mbp_ram_sp #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam bit USE_FLOPS = (BITS <= 4096);
  localparam bit USE_256X32 = !USE_FLOPS && (WIDTH == 32) && (DEPTH <= 1024);
  localparam bit USE_2048X39 = !USE_FLOPS && (WIDTH == 32) && (DEPTH > 1024);
  localparam bit USE_512X8 = !USE_FLOPS && (WIDTH == 8);
  localparam int unsigned TILE_DEPTH = USE_256X32 ? 256 : USE_2048X39 ? 2048 : USE_512X8 ? 512 : DEPTH;
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned SEL_W = (TILES > 1) ? $clog2(TILES) : 1;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end

  end else begin : g_macros

    logic [  TILES-1:0][WIDTH-1:0] tile_rdata;
    logic [  SEL_W-1:0]            sel;
    logic [  SEL_W-1:0]            sel_q;
    logic [TILE_AW-1:0]            tile_addr;

    assign tile_addr = addr_i[TILE_AW-1:0];

    if (TILES > 1) begin : g_sel
      assign sel = SEL_W'(addr_i >> TILE_AW);
    end else begin : g_one
      assign sel = '0;
    end

    // Output select follows the tile of the last read
    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        sel_q <= sel;
      end
    end

    assign rdata_o = tile_rdata[sel_q];

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      logic tile_ce;

      assign tile_ce = ce_i && (sel == SEL_W'(t));

      if (USE_256X32) begin : g_m256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_i),
            .rd_out (tile_rdata[t])
        );
      end else if (USE_2048X39) begin : g_m2048x39
        logic [38:0] wide_rdata;

        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  ({7'd0, wdata_i}),
            .rd_out (wide_rdata)
        );

        assign tile_rdata[t] = wide_rdata[WIDTH-1:0];
      end else if (USE_512X8) begin : g_m512x8
        fakeram_512x8 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_i),
            .rd_out (tile_rdata[t])
        );
      end else begin : g_unsupported
        $error("mbp_ram_sp: no macro for DEPTH %0d WIDTH %0d", DEPTH, WIDTH);
      end
    end

  end

endmodule
