// Two-read two-write flop array behind the RAM wrapper.
module alp_ram_2r2w (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data,
    pwr_ack,
    iso
);

  parameter DEPTH = 40;
  parameter WIDTH = 64;
  parameter ADDR_W = 6;

  localparam RD_PORTS = 2;
  localparam WR_PORTS = 2;
  localparam INDEX_W = $clog2(DEPTH);  // read index, below ADDR_W for a power-of-two depth

  input clk;
  input [WR_PORTS-1:0] wr_en;
  input [WR_PORTS*ADDR_W-1:0] wr_addr;
  input [WR_PORTS*WIDTH-1:0] wr_data;
  input [RD_PORTS-1:0] rd_en;
  input [RD_PORTS*ADDR_W-1:0] rd_addr;
  output [RD_PORTS*WIDTH-1:0] rd_data;
  input pwr_ack;  // power switch acknowledge
  input iso;  // isolation clamp

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // WRITE
  // Port 1 is applied last; the writeback buffer never names one entry on both ports.
  integer wr_entry;
  integer wr_port;

  always @(posedge clk) begin
    for (wr_entry = 0; wr_entry < DEPTH; wr_entry = wr_entry + 1) begin
      for (wr_port = 0; wr_port < WR_PORTS; wr_port = wr_port + 1) begin
        if (wr_en[wr_port] && wr_addr[wr_port*ADDR_W+:ADDR_W] == wr_entry[ADDR_W-1:0]) begin
          mem[wr_entry] <= wr_data[wr_port*WIDTH+:WIDTH];
        end
      end
    end
  end

  // POWER-OFF MODEL
`ifndef SYNTHESIS
  // Simulation only. An entry is valid from its last write until the switch
  // acknowledge falls; a stale entry reads back inverted, so a value kept
  // across power-off shows up as a wrong operand.
  reg [DEPTH-1:0] entry_live;
  integer live_entry;
  integer live_port;

  always @(posedge clk or negedge pwr_ack) begin
    if (!pwr_ack) begin
      entry_live <= {DEPTH{1'b0}};
    end else begin
      for (live_entry = 0; live_entry < DEPTH; live_entry = live_entry + 1) begin
        for (live_port = 0; live_port < WR_PORTS; live_port = live_port + 1) begin
          if (wr_en[live_port] && wr_addr[live_port*ADDR_W+:ADDR_W] == live_entry[ADDR_W-1:0]) begin
            entry_live[live_entry] <= 1'b1;
          end
        end
      end
    end
  end

  wire [DEPTH-1:0] entry_scramble = ~entry_live;
`else
  wire [DEPTH-1:0] entry_scramble = {DEPTH{1'b0}};
`endif

  // READ AND ISOLATION CLAMP
  // Each port reads through a mux tree on its address bits, which buffer
  // more cheaply than a decoded select per entry. An enabled port always
  // names an entry below the depth, so the index drops the address bits
  // above it.
  reg [RD_PORTS*WIDTH-1:0] read_word;
  reg [INDEX_W-1:0] rd_index;
  integer rd_port;

  always @* begin
    for (rd_port = 0; rd_port < RD_PORTS; rd_port = rd_port + 1) begin
      rd_index = rd_addr[rd_port*ADDR_W+:INDEX_W];
      read_word[rd_port*WIDTH+:WIDTH] = mem[rd_index] ^ {WIDTH{entry_scramble[rd_index]}};
    end
  end

  genvar rp;
  generate
    for (rp = 0; rp < RD_PORTS; rp = rp + 1) begin : g_read
      assign rd_data[rp*WIDTH+:WIDTH] = (rd_en[rp] && !iso) ? read_word[rp*WIDTH+:WIDTH] : {WIDTH{1'b0}};
    end
  endgenerate

endmodule
