// APB4 master

module tcms_apb_bfm #(
    parameter int unsigned Seed = 7
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [11:0] paddr_o,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i
);

  import tcms_top_tb_pkg::*;

  localparam int unsigned ReadyWaitLimit = 64;

  tb_random    rng = new(Seed);
  int unsigned errors = 0;
  int unsigned transfers = 0;

  initial begin
    paddr_o   = '0;
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // One transfer, started right after a clock edge. Strobes and protection
  // are random because the block ignores them.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit slverr);
    int unsigned waits;
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o  <= write;
    paddr_o   <= addr;
    pwdata_o  <= write ? wdata : rng.next();
    pstrb_o   <= 4'(rng.next());
    pprot_o   <= 3'(rng.next());
    @(posedge clk_i);
    penable_o <= 1'b1;
    waits = 0;
    @(posedge clk_i);
    while (!pready_i) begin
      waits++;
      if (waits > ReadyWaitLimit) begin
        $error("apb: no pready at address 0x%03h", addr);
        errors++;
        break;
      end
      @(posedge clk_i);
    end
    rdata  = prdata_i;
    slverr = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    transfers++;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    transfer(1'b1, addr, data, rdata, slverr);
    if (slverr) begin
      $error("apb: write of 0x%08h to 0x%03h completed with pslverr", data, addr);
      errors++;
    end
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    transfer(1'b0, addr, '0, data, slverr);
    if (slverr) begin
      $error("apb: read of 0x%03h completed with pslverr", addr);
      errors++;
    end
  endtask

  // Access an unmapped address, which must fail, read 0 and change nothing
  task automatic expect_slverr(input bit write, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    transfer(write, addr, data, rdata, slverr);
    if (!slverr) begin
      $error("apb: %s of 0x%03h completed without pslverr", write ? "write" : "read", addr);
      errors++;
    end
    if (!write && rdata !== '0) begin
      $error("apb: unmapped read of 0x%03h returned 0x%08h", addr, rdata);
      errors++;
    end
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      $error("apb: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected,
             mask);
      errors++;
    end
  endtask

endmodule
