// Reset synchronizer, asserted asynchronously and released on the second clock edge.
// The release stage has COPIES flops, all fed from the one first stage, so that every
// copy releases in the same cycle and each can be placed next to the reset pins it
// drives.
module rvr_reset_sync #(
    parameter integer COPIES = 1
) (
    input  wire              clk,
    input  wire              rst_n_in,
    output wire [COPIES-1:0] rst_n_out
);

  reg meta_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
    end
  end

  // release stage
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      reg sync_q;

      // Synthesis merges flops with the same inputs, so every copy is kept.
      (* keep *)
      always @(posedge clk or negedge rst_n_in) begin
        if (!rst_n_in) begin
          sync_q <= 1'b0;
        end else begin
          sync_q <= meta_q;
        end
      end

      assign rst_n_out[copy] = sync_q;
    end
  endgenerate

endmodule
