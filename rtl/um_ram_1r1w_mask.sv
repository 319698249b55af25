// One-read one-write RAM wrapper with part write enables

module um_ram_1r1w_mask #(
    parameter  int unsigned WIDTH     = 54,
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned PARTS     = 1,
    parameter  bit          FORWARDED = 1'b0,
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic [ PARTS-1:0] wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  `include "um_assert.svh"

  localparam int unsigned PART_W = WIDTH / PARTS;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_MIN_BITS = 2048;

  // Read data is defined only in the cycle after a read. A macro gives no
  // data after a cycle without a read, unlike the flops of um_ram_1r1w.

  // Pick a register-file macro from the shape
  // An array goes to a platform shape when it holds at least MACRO_MIN_BITS,
  // fills at least half of the macro's words and three quarters of the bits
  // of the macros placed side by side.
  localparam int unsigned TILES_64X64 = (WIDTH + 63) / 64;
  localparam int unsigned TILES_32X46 = (WIDTH + 45) / 46;
  localparam bit LARGE = WIDTH * DEPTH >= MACRO_MIN_BITS;
  localparam bit FITS_64X64 = LARGE && DEPTH <= 64 && 2 * DEPTH >= 64
      && 4 * WIDTH >= 3 * 64 * TILES_64X64;
  localparam bit FITS_32X46 = LARGE && DEPTH <= 32 && 2 * DEPTH >= 32
      && 4 * WIDTH >= 3 * 46 * TILES_32X46;

  if (PART_W * PARTS != WIDTH) begin : g_bad_parts
    $error("um_ram_1r1w_mask: %0d bits do not split into %0d parts", WIDTH, PARTS);
  end

  if (FITS_64X64 || FITS_32X46) begin : g_macro
    localparam int unsigned MACRO_W = FITS_64X64 ? 64 : 46;
    localparam int unsigned MACRO_ADDR_W = FITS_64X64 ? 6 : 5;
    localparam int unsigned TILES = FITS_64X64 ? TILES_64X64 : TILES_32X46;
    localparam int unsigned PADDED_W = MACRO_W * TILES;

    logic [       WIDTH-1:0] wr_mask;
    logic [    PADDED_W-1:0] rd_padded;
    logic [    PADDED_W-1:0] wr_padded;
    logic [    PADDED_W-1:0] mask_padded;
    logic [MACRO_ADDR_W-1:0] rd_addr;
    logic [MACRO_ADDR_W-1:0] wr_addr;

    // Widen each part's enable to its bits
    // A word of one part is written whole, so its mask is tied high and the
    // enable alone gates the write, which keeps the mask pins off that net.
    if (PARTS == 1) begin : g_whole
      assign wr_mask = '1;
    end else begin : g_parts
      for (genvar p = 0; p < PARTS; p++) begin : g_mask
        assign wr_mask[p*PART_W+:PART_W] = {PART_W{wr_en_i[p]}};
      end
    end

    assign wr_padded   = PADDED_W'(wr_data_i);
    assign mask_padded = PADDED_W'(wr_mask);
    assign rd_addr     = MACRO_ADDR_W'(rd_addr_i);
    assign wr_addr     = MACRO_ADDR_W'(wr_addr_i);

    // Place the macros side by side
    for (genvar t = 0; t < TILES; t++) begin : g_tile
      if (FITS_64X64) begin : g_rf64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_en_i),
            .raddr_in (rd_addr),
            .rdata_out(rd_padded[MACRO_W*t+:MACRO_W]),
            .wclk     (clk_i),
            .wen_in   (|wr_en_i),
            .waddr_in (wr_addr),
            .wdata_in (wr_padded[MACRO_W*t+:MACRO_W]),
            .wmask_in (mask_padded[MACRO_W*t+:MACRO_W])
        );
      end else begin : g_rf32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_en_i),
            .raddr_in (rd_addr),
            .rdata_out(rd_padded[MACRO_W*t+:MACRO_W]),
            .wclk     (clk_i),
            .wen_in   (|wr_en_i),
            .waddr_in (wr_addr),
            .wdata_in (wr_padded[MACRO_W*t+:MACRO_W]),
            .wmask_in (mask_padded[MACRO_W*t+:MACRO_W])
        );
      end
    end

    assign rd_data_o = rd_padded[WIDTH-1:0];

    // Leave the padding bits unwritten and unread
    logic unused_padding;
    if (PADDED_W > WIDTH) begin : g_pad
      assign unused_padding = ^rd_padded[PADDED_W-1:WIDTH];
    end else begin : g_no_pad
      assign unused_padding = 1'b0;
    end
  end else if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < PARTS; p++) begin
        if (wr_en_i[p]) begin
          mem_q[wr_addr_i][p*PART_W+:PART_W] <= wr_data_i[p*PART_W+:PART_W];
        end
      end
    end

    // Read before write on a same-address collision
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end else begin : g_too_large
    // Arrays above the flop limit must be banked by the caller.
    $error("um_ram_1r1w_mask: %0d x %0d fits no macro and is over the flop limit", DEPTH, WIDTH);
  end

  // Check addresses
  `UM_ASSERT(ram_wr_addr_range, |wr_en_i |-> int'(wr_addr_i) < DEPTH, clk_i, 1'b1)
  `UM_ASSERT(ram_rd_addr_range, rd_en_i |-> int'(rd_addr_i) < DEPTH, clk_i, 1'b1)

  // A macro word is never read and written in one cycle
  // The macro leaves the read data undefined, where the flops return the old
  // word. A user that replaces the read data of every such part with the
  // written data sets FORWARDED and checks that itself.
  if ((FITS_64X64 || FITS_32X46) && !FORWARDED) begin : g_macro_checks
    `UM_ASSERT(ram_read_write_apart, rd_en_i && |wr_en_i |-> rd_addr_i != wr_addr_i, clk_i, 1'b1)
  end

endmodule
