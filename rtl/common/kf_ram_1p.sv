// Single-port RAM wrapper
//
// Simulation and lint use a behavioral array. With KF_MACROS defined (only the
// synthesis flow does that) every array over FLOP_MAX_BITS is built from IHP
// SG13G2 single-port macros, tiled 64 bits wide and split by address into rows
// of at most 2,048 words. Read data appears the cycle after the read and holds
// until the next read, on both builds. With OUTPUT_REG set it appears one
// cycle later from flops that every macro output drives directly, and the row
// select follows them. A write changes only the bits set in the write mask,
// which drives the macros' bit masks.
module kf_ram_1p #(
    parameter int DEPTH      = 1024,
    parameter int WIDTH      = 64,
    parameter bit OUTPUT_REG = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic [        WIDTH-1:0] i_wmask,
    output logic [        WIDTH-1:0] o_rdata
);

  // Macro geometry
  localparam int MACRO_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : (DEPTH <= 1024) ? 1024 : 2048;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int TILE_W = 64;
  localparam int TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int LAST_BITS = WIDTH - TILE_W * (TILES - 1);
  localparam int LAST_W = (MACRO_DEPTH == 2048) ? 64 : (LAST_BITS <= 16) ? 16 : (LAST_BITS <= 32) ? 32 : (MACRO_DEPTH == 256 && LAST_BITS <= 48) ? 48 : 64;

`ifdef KF_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_r;
    logic [ROWS-1:0][TILES*TILE_W-1:0] row_rdata;
    logic [TILES*TILE_W-1:0] wdata_wide;
    logic [TILES*TILE_W-1:0] wmask_wide;

    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign wdata_wide = (TILES * TILE_W)'(i_wdata);
    assign wmask_wide = (TILES * TILE_W)'(i_wmask);
    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // The unselected rows keep their outputs, so holding the row of the last
    // read is enough to hold the read data.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    if (OUTPUT_REG) begin : g_out_reg
      // The macros' clock to data leaves no time for the row select in
      // front of a flop, so every macro output is captured on its own.
      logic [ROWS-1:0][TILES*TILE_W-1:0] row_rdata_r;
      logic [ROW_W-1:0] out_row_r;

      always_ff @(posedge i_clk) begin
        row_rdata_r <= row_rdata;
        out_row_r   <= read_row_r;
      end

      assign o_rdata = WIDTH'(row_rdata_r[out_row_r]);
    end else begin : g_out_direct
      assign o_rdata = WIDTH'(row_rdata[read_row_r]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic row_en;

      assign row_en = i_en && (row == ROW_W'(r));

      for (genvar t = 0; t < TILES; t++) begin : g_tiles
        localparam int MACRO_W = (t == TILES - 1) ? LAST_W : TILE_W;
        localparam int USED_W = (t == TILES - 1) ? LAST_BITS : TILE_W;
        logic [MACRO_W-1:0] tile_wdata;
        logic [MACRO_W-1:0] tile_wmask;
        logic [MACRO_W-1:0] tile_rdata;

        assign tile_wdata = MACRO_W'(wdata_wide[t*TILE_W+:USED_W]);
        assign tile_wmask = MACRO_W'(wmask_wide[t*TILE_W+:USED_W]);
        assign row_rdata[r][t*TILE_W+:TILE_W] = TILE_W'(tile_rdata);

`ifdef KF_MACROS
        // BIST port idle, A_DLY tied high as the macro datasheet requires
        `define KF_RAM_1P_MACRO(NAME) \
        NAME u_macro ( \
          .A_CLK      (i_clk), \
          .A_MEN      (row_en), \
          .A_WEN      (i_we), \
          .A_REN      (!i_we), \
          .A_ADDR     (macro_addr), \
          .A_DIN      (tile_wdata), \
          .A_DLY      (1'b1), \
          .A_DOUT     (tile_rdata), \
          .A_BM       (tile_wmask), \
          .A_BIST_CLK (1'b0), \
          .A_BIST_EN  (1'b0), \
          .A_BIST_MEN (1'b0), \
          .A_BIST_WEN (1'b0), \
          .A_BIST_REN (1'b0), \
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}), \
          .A_BIST_DIN ({MACRO_W{1'b0}}), \
          .A_BIST_BM  ({MACRO_W{1'b0}}) \
        );

        if (MACRO_DEPTH == 2048 && MACRO_W == 64) begin : g_2048x64
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
        end else if (MACRO_DEPTH == 1024 && MACRO_W == 64) begin : g_1024x64
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
        end else if (MACRO_DEPTH == 1024 && MACRO_W == 32) begin : g_1024x32
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
        end else if (MACRO_DEPTH == 1024 && MACRO_W == 16) begin : g_1024x16
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
        end else if (MACRO_DEPTH == 512 && MACRO_W == 64) begin : g_512x64
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
        end else if (MACRO_DEPTH == 512 && MACRO_W == 32) begin : g_512x32
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
        end else if (MACRO_DEPTH == 512 && MACRO_W == 16) begin : g_512x16
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
        end else if (MACRO_DEPTH == 256 && MACRO_W == 64) begin : g_256x64
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
        end else if (MACRO_DEPTH == 256 && MACRO_W == 48) begin : g_256x48
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
        end else if (MACRO_DEPTH == 256 && MACRO_W == 32) begin : g_256x32
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
        end else if (MACRO_DEPTH == 256 && MACRO_W == 16) begin : g_256x16
          `KF_RAM_1P_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
        end else begin : g_unsupported
          $error("kf_ram_1p: no SG13G2 macro of %0d x %0d", MACRO_DEPTH, MACRO_W);
        end

        `undef KF_RAM_1P_MACRO
`endif
      end
    end
  end else begin : g_flops
    // Behavioral array
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= (mem[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    if (OUTPUT_REG) begin : g_out_reg
      logic [WIDTH-1:0] out_r;

      always_ff @(posedge i_clk) begin
        out_r <= rdata_r;
      end

      assign o_rdata = out_r;
    end else begin : g_out_direct
      assign o_rdata = rdata_r;
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
