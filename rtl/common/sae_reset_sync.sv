// Reset synchronizer: asserts at once, releases two clock edges after rst_n rises
module sae_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  (* keep *)logic stage1;
  (* keep *)logic stage2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1 <= 1'b0;
      stage2 <= 1'b0;
    end else begin
      stage1 <= 1'b1;
      stage2 <= stage1;
    end
  end

  assign rst_sync_n = stage2;

endmodule
