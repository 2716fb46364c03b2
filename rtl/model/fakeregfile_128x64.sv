// Register-file macro model, 128 x 64

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Words = 128;

  logic [63:0] mem[Words];

  // Write under the bit mask
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int w = 0; w < Words; w++) begin
          mem[w] <= 'x;
        end
      end else begin
        mem[waddr_in] <= 'x;
      end
    end
  end

  // Read, holding the word until the next read. The two clocks are one net
  // in this design, so the write pins seen at the read edge belong to a
  // write on that same edge.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      if (wen_in !== 1'b0 && ($isunknown(waddr_in) || waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
