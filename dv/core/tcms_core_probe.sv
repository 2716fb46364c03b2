// Wrapper activity probes

package tcms_core_probe_pkg;

  longint unsigned pipe_enables;
  longint unsigned ram_enables;
  longint unsigned pair_collisions;
  longint unsigned half_collisions;

  // Row accesses at R1 by cache path (hit, allocate, bypass), forward stage
  // and victim forward, and folds by distance to their target
  longint unsigned path_forwards[3][4][2];
  longint unsigned victim_writebacks;
  longint unsigned fold_distances[4];

endpackage

// Pipeline register enables
module tcms_core_pipe_probe (
    input logic clk_i,
    input logic en_i
);

  always @(posedge clk_i) begin
    if (en_i === 1'b1) begin
      tcms_core_probe_pkg::pipe_enables++;
    end
  end

endmodule

// RAM enables, and reads of a pair word in the cycle it is written
module tcms_core_ram_probe #(
    parameter int unsigned AddrWidth = 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 re_i,
    input logic [AddrWidth-1:0] raddr_i,
    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [          1:0] wmask_i,
    input logic                 clr_i
);

  bit trace;

  initial begin
    trace = $test$plusargs("trace_ram");
  end

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      if (trace && (re_i === 1'b1 || we_i === 1'b1)) begin
        $display("RAM %0t %m%s%s", $time, re_i ? $sformatf(" read %0d", raddr_i) : "",
                 we_i ? $sformatf(" write %0d mask %b", waddr_i, wmask_i) : "");
      end
      if (re_i === 1'b1 || we_i === 1'b1 || clr_i === 1'b1) begin
        tcms_core_probe_pkg::ram_enables++;
      end
      if (re_i === 1'b1 && we_i === 1'b1 && raddr_i === waddr_i) begin
        if (wmask_i === 2'b11) begin
          tcms_core_probe_pkg::half_collisions++;
        end else begin
          tcms_core_probe_pkg::pair_collisions++;
        end
      end
    end
  end

endmodule

// Cache path and forward source of every issued row access
module tcms_core_path_probe
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input issue_t [NumSlots-1:0] issue_i
);

  bit trace;

  initial begin
    trace = $test$plusargs("trace_issue");
  end

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (trace && (issue_i[s].valid === 1'b1 || issue_i[s].marker === 1'b1)) begin
          string line;
          line = $sformatf(
              "R1 %0t slot %0d%s%s copy %0d",
              $time,
              s,
              issue_i[s].marker ? " marker" : "",
              issue_i[s].fold ? $sformatf(
                  " fold d%0d", issue_i[s].fold_dist
              ) : "",
              issue_i[s].copy
          );
          for (int r = 0; r < NumRows; r++) begin
            line = {
              line,
              $sformatf(
                  " | r%0d %0d %s%s way %0d fwd %0d%s",
                  r,
                  issue_i[s].tuple[r],
                  issue_i[s].hit[r] ? "hit" : (issue_i[s].alloc[r] ? "alloc" : "byp"),
                  issue_i[s].victim_wb[r] ? $sformatf(
                      " evict w%0d", issue_i[s].victim_word[r]
                  ) : "",
                  issue_i[s].way[r],
                  issue_i[s].fwd[r].stage,
                  issue_i[s].fwd[r].victim ? "v" : ""
              )
            };
          end
          $display("%s", line);
        end
        if (issue_i[s].valid === 1'b1 && issue_i[s].fold === 1'b1) begin
          tcms_core_probe_pkg::fold_distances[issue_i[s].fold_dist]++;
        end else if (issue_i[s].valid === 1'b1) begin
          for (int r = 0; r < NumRows; r++) begin
            int path;
            path = issue_i[s].hit[r] ? 0 : (issue_i[s].alloc[r] ? 1 : 2);
            tcms_core_probe_pkg::path_forwards[path][issue_i[s].fwd[r].stage][issue_i[s].fwd[r].victim]++;
            if (issue_i[s].victim_wb[r] === 1'b1) begin
              tcms_core_probe_pkg::victim_writebacks++;
            end
          end
        end
      end
    end
  end

endmodule

bind tcms_bank_ctrl tcms_core_path_probe u_path_probe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .issue_i(issue_i)
);

bind tcms_pipe_reg tcms_core_pipe_probe u_pipe_probe (
    .clk_i(clk_i),
    .en_i (en_i)
);

bind tcms_ram_1r1w tcms_core_ram_probe #(
    .AddrWidth($bits(raddr_i))
) u_ram_probe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (re_i),
    .raddr_i(raddr_i),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .wmask_i(wmask_i),
    .clr_i  (clr_i)
);
