// ----------------------------------------------------------------------------
// ovf_fifo_formal.sv: FIFO order and flag proof
// ----------------------------------------------------------------------------
module ovf_fifo_formal #(
    parameter integer WIDTH = 4,
    parameter integer DEPTH = 5
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    out_ready,
    pick
);

  localparam integer COUNT_W = $clog2(DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [WIDTH-1:0] in_data;
  input wire out_ready;
  input wire pick;

  wire               in_ready;
  wire               out_valid;
  wire [  WIDTH-1:0] out_data;
  wire [COUNT_W-1:0] count;

  ovf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Any one accepted word can be picked. Its data and the number of words
  // ahead of it are kept, and it must leave after exactly those words.
  reg                init = 1'b1;
  reg  [COUNT_W-1:0] ref_count;
  reg                track_busy;
  reg  [  WIDTH-1:0] track_data;
  reg  [COUNT_W-1:0] track_ahead;

  wire               push = in_valid && in_ready;
  wire               pop = out_valid && out_ready;
  wire               track_out = track_busy && pop && (track_ahead == {COUNT_W{1'b0}});

  always @(posedge clk) begin
    init <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count   <= {COUNT_W{1'b0}};
      track_busy  <= 1'b0;
      track_data  <= {WIDTH{1'b0}};
      track_ahead <= {COUNT_W{1'b0}};
    end else begin
      ref_count <= ref_count + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
      if (track_busy) begin
        if (track_out) begin
          track_busy <= 1'b0;
        end else if (pop) begin
          track_ahead <= track_ahead - {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end
      end else if (push && pick) begin
        track_busy  <= 1'b1;
        track_data  <= in_data;
        track_ahead <= ref_count - {{(COUNT_W - 1) {1'b0}}, pop};
      end
    end
  end

  always @* begin
    if (init) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init && rst_n) begin
      // flags and count exact
      assert (count == ref_count);
      assert (ref_count <= DEPTH);
      assert (in_ready == (ref_count != DEPTH));
      assert (out_valid == (ref_count != {COUNT_W{1'b0}}));

      // picked word leaves in order, once, with its data
      if (track_busy) begin
        assert (track_ahead < ref_count);
      end
      if (track_out) begin
        assert (out_data == track_data);
      end
    end
  end

endmodule
