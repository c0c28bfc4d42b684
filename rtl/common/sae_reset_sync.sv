// One copy of the triplicated reset synchronizer. Assertion is immediate, and
// release comes on the second clock edge after rst_n rises. Each copy keeps its
// own first stage, but its second stage takes the majority of all three first
// stages, so the three copies release on the same edge even when rst_n rises
// so close to an edge that one first stage resolves differently.
module sae_reset_sync (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [2:0] first_stages,
    output logic       first_stage,
    output logic       rst_sync_n
);

  (* keep *)logic stage1;
  (* keep *)logic stage2;
  logic vote;

  assign vote = (first_stages[0] & first_stages[1]) | (first_stages[0] & first_stages[2]) |
                (first_stages[1] & first_stages[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1 <= 1'b0;
      stage2 <= 1'b0;
    end else begin
      stage1 <= 1'b1;
      stage2 <= vote;
    end
  end

  assign first_stage = stage1;
  assign rst_sync_n  = stage2;

`ifndef SYNTHESIS
  // A copy in reset follows the vote, so all three leave it on the same edge
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n) !stage2 |=> stage2 == $past(vote));
`endif

endmodule
