// Stateful stage RAM cover points

module tcms_salu_ram_cover_points #(
    parameter  int unsigned Depth     = 512,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 re_i,
    input logic [AddrWidth-1:0] raddr_i,
    input logic                 we_i,
    input logic                 clr_i
);

  // Remember the last read and write
  logic                 read_q;
  logic                 written_q;
  logic [AddrWidth-1:0] read_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      written_q   <= 1'b0;
      read_addr_q <= '0;
    end else begin
      read_q      <= re_i;
      written_q   <= we_i;
      read_addr_q <= raddr_i;
    end
  end

  // Reads and writes as the memory counts see them
  RamReadAndWrite_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) re_i && we_i);
  RamReadsBackToBack_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) re_i && read_q && raddr_i != read_addr_q);
  RamWritesBackToBack_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) we_i && written_q);
  RamClear_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clr_i);

endmodule

// Bind through ports only
bind tcms_ram_1r1w tcms_salu_ram_cover_points #(.Depth(Depth)) u_salu_ram_cover_points (.*);
