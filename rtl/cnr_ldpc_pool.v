`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

module cnr_ldpc_pool #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer NUM_ENGINES = 2,
    parameter integer SLOT_W = $clog2(2 * NUM_CARRIERS),
    parameter integer POOL_ADDR_W = $clog2(2 * NUM_CARRIERS * 48)
) (
    input wire clk,
    input wire rst_n,

    // staging writes, never refused
    input wire                              wr_en,
    input wire [                SLOT_W-1:0] wr_slot,
    input wire [`CNR_LDPC_WORD_INDEX_W-1:0] wr_word,
    input wire [ `CNR_LDPC_POOL_WORD_W-1:0] wr_data,

    // loader reads
    input  wire [            NUM_ENGINES-1:0] rd_valid,
    output wire [            NUM_ENGINES-1:0] rd_ready,
    input  wire [NUM_ENGINES*POOL_ADDR_W-1:0] rd_addr,
    output wire [            NUM_ENGINES-1:0] rd_data_valid,
    output wire [  `CNR_LDPC_POOL_WORD_W-1:0] rd_data
);

  localparam integer SLOTS = 2 * NUM_CARRIERS;
  localparam integer BANK_ADDR_W = SLOT_W + 4;
  localparam integer BANK_DEPTH = 1 << BANK_ADDR_W;
  localparam integer ENGINE_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam integer WORD_W = `CNR_LDPC_WORD_INDEX_W;
  localparam integer QUOTIENT_W = POOL_ADDR_W - 4 + 11;
  localparam integer LAST = NUM_ENGINES - 1;
  localparam [ENGINE_W-1:0] LAST_ENGINE = LAST[ENGINE_W-1:0];

  integer e;
  integer n;
  integer distance;
  wire [31:0] next_engine;

  reg [WORD_W:0] fill_reg[0:SLOTS-1];
  reg [ENGINE_W-1:0] next_engine_reg;

  // port request
  reg ram_en_reg;
  reg ram_we_reg;
  reg [POOL_ADDR_W-1:0] ram_addr_reg;
  reg [`CNR_LDPC_POOL_WORD_W-1:0] ram_wdata_reg;
  reg [1:0] read_bank_reg;
  wire [3*`CNR_LDPC_POOL_WORD_W-1:0] ram_rdata;
  reg [`CNR_LDPC_POOL_WORD_W-1:0] bank_rdata;

  // read return
  reg [NUM_ENGINES-1:0] return1_reg;
  reg [NUM_ENGINES-1:0] return2_reg;
  reg [SLOT_W-1:0] return_slot_reg;
  reg [WORD_W-1:0] return_word_reg;
  reg return_written_reg;

  reg [NUM_ENGINES-1:0] grant;
  reg [ENGINE_W-1:0] grant_engine;
  reg [POOL_ADDR_W-1:0] grant_addr;
  reg found;

  wire [QUOTIENT_W-1:0] quotient;
  wire [SLOT_W-1:0] grant_slot;
  wire [POOL_ADDR_W-1:0] slot_base;
  wire [POOL_ADDR_W-1:0] grant_word_wide;
  wire [POOL_ADDR_W-1:0] wr_addr;
  wire unused_bits;

  // reads in turn after the engine last served
  assign next_engine = {{(32 - ENGINE_W) {1'b0}}, next_engine_reg};

  always @(*) begin
    grant = {NUM_ENGINES{1'b0}};
    grant_engine = {ENGINE_W{1'b0}};
    grant_addr = {POOL_ADDR_W{1'b0}};
    found = 1'b0;
    for (n = 0; n < NUM_ENGINES; n = n + 1) begin
      for (e = 0; e < NUM_ENGINES; e = e + 1) begin
        distance = (e >= next_engine) ? e - next_engine : e + NUM_ENGINES - next_engine;
        if (!found && rd_valid[e] && distance == n) begin
          found = 1'b1;
          grant_engine = e[ENGINE_W-1:0];
          grant[e] = !wr_en;
          grant_addr = rd_addr[e*POOL_ADDR_W+:POOL_ADDR_W];
        end
      end
    end
  end

  assign rd_ready = grant;

  // slot of a read address, addr / 48 as (addr / 16) * 683 / 2048, exact below 24,576
  assign quotient = grant_addr[POOL_ADDR_W-1:4] * 11'd683;
  assign grant_slot = quotient[11+:SLOT_W];
  assign slot_base = {1'b0, grant_slot, 5'd0} + {2'b0, grant_slot, 4'd0};
  assign grant_word_wide = grant_addr - slot_base;
  assign unused_bits = ^{quotient, grant_word_wide};
  assign wr_addr = {1'b0, wr_slot, 5'd0} + {2'b0, wr_slot, 4'd0} + {{(POOL_ADDR_W - WORD_W) {1'b0}}, wr_word};

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_en_reg <= 1'b0;
      ram_we_reg <= 1'b0;
      next_engine_reg <= {ENGINE_W{1'b0}};
      return1_reg <= {NUM_ENGINES{1'b0}};
      return2_reg <= {NUM_ENGINES{1'b0}};
    end else begin
      ram_en_reg <= wr_en || (grant != {NUM_ENGINES{1'b0}});
      ram_we_reg <= wr_en;
      if (grant != {NUM_ENGINES{1'b0}}) begin
        next_engine_reg <= (grant_engine == LAST_ENGINE) ? {ENGINE_W{1'b0}} : grant_engine + 1'b1;
      end
      return1_reg <= grant;
      return2_reg <= return1_reg;
    end
  end

  always @(posedge clk) begin
    ram_addr_reg <= wr_en ? wr_addr : grant_addr;
    ram_wdata_reg <= wr_data;
    return_slot_reg <= grant_slot;
    return_word_reg <= grant_word_wide[WORD_W-1:0];
    return_written_reg <= ({1'b0, return_word_reg} < fill_reg[return_slot_reg]);
  end

  // words past the last one written, such as the rest of a truncated codeword, read as zero LLRs
  always @(posedge clk) begin
    for (n = 0; n < SLOTS; n = n + 1) begin
      if (!rst_n) begin
        fill_reg[n] <= {(WORD_W + 1) {1'b0}};
      end else if (wr_en && wr_slot == n[SLOT_W-1:0]) begin
        fill_reg[n] <= {1'b0, wr_word} + 1'b1;
      end
    end
  end

  // three banks of 2^n words, so that the bank is the top of the linear address
  genvar bank;
  generate
    for (bank = 0; bank < 3; bank = bank + 1) begin : g_bank
      cnr_ram_sp #(
          .WIDTH (`CNR_LDPC_POOL_WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en_reg && ram_addr_reg[POOL_ADDR_W-1:BANK_ADDR_W] == bank),
          .we   (ram_we_reg),
          .addr (ram_addr_reg[BANK_ADDR_W-1:0]),
          .wdata(ram_wdata_reg),
          .rdata(ram_rdata[bank*`CNR_LDPC_POOL_WORD_W+:`CNR_LDPC_POOL_WORD_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (ram_en_reg && !ram_we_reg) begin
      read_bank_reg <= ram_addr_reg[POOL_ADDR_W-1:BANK_ADDR_W];
    end
  end

  always @(*) begin
    case (read_bank_reg)
      2'd0: bank_rdata = ram_rdata[0+:`CNR_LDPC_POOL_WORD_W];
      2'd1: bank_rdata = ram_rdata[`CNR_LDPC_POOL_WORD_W+:`CNR_LDPC_POOL_WORD_W];
      default: bank_rdata = ram_rdata[2*`CNR_LDPC_POOL_WORD_W+:`CNR_LDPC_POOL_WORD_W];
    endcase
  end

  assign rd_data_valid = return2_reg;
  assign rd_data = return_written_reg ? bank_rdata : {`CNR_LDPC_POOL_WORD_W{1'b0}};

endmodule
