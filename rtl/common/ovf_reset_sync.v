// ----------------------------------------------------------------------------
// ovf_reset_sync.v: asynchronous assert, synchronized release
// ----------------------------------------------------------------------------
module ovf_reset_sync (
    clk,
    rst_n_in,
    rst_n_out
);

  input clk;
  input rst_n_in;
  output rst_n_out;

  reg rst_sync_s1;
  reg rst_sync_s2;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_sync_s1 <= 1'b0;
      rst_sync_s2 <= 1'b0;
    end else begin
      rst_sync_s1 <= 1'b1;
      rst_sync_s2 <= rst_sync_s1;
    end
  end

  assign rst_n_out = rst_sync_s2;

endmodule
