// ----------------------------------------------------------------------------
// ovf_ingest_skid.v: registered input stage of the stream port
// ----------------------------------------------------------------------------
module ovf_ingest_skid #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    sk_valid,
    sk_ready,
    sk_data,
    sk_last,
    sk_held,
    sk_idle
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input [63:0] s_axis_tdata;
  input s_axis_tvalid;
  output s_axis_tready;
  input s_axis_tlast;
  output sk_valid;
  input sk_ready;
  output [63:0] sk_data;
  output sk_last;
  output sk_held;
  output sk_idle;

  // ==========================================================================
  // State
  // ==========================================================================
  reg sk_ready_q;
  reg sk_spare_valid;
  reg [63:0] sk_spare_data;
  reg sk_spare_last;
  reg sk_out_valid;
  reg [63:0] sk_out_data;
  reg sk_out_last;
  reg sk_in_packet;
  reg sk_idle_q;

  // ==========================================================================
  // Control
  // ==========================================================================
  // The port ready is the registered complement of the spare register's
  // valid, so a beat taken while the output register is held always finds
  // the spare register free. It is reset low and rises at the first edge
  // after reset, which also serves as the out-of-reset flag of the port.
  wire in_take = s_axis_tvalid & sk_ready_q;
  wire out_free = ~sk_out_valid | sk_ready;
  wire spare_next = ~out_free & (sk_spare_valid | in_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_ready_q     <= 1'b0;
      sk_spare_valid <= 1'b0;
      sk_out_valid   <= 1'b0;
    end else begin
      sk_ready_q     <= ~spare_next;
      sk_spare_valid <= spare_next;
      if (out_free) begin
        sk_out_valid <= sk_spare_valid | in_take;
      end
    end
  end

  // ==========================================================================
  // Idle input
  // ==========================================================================
  // A cycle is idle when s_axis_tvalid is low between packets. The flag is
  // registered to keep the port input off the parser's idle counter.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_in_packet <= 1'b0;
      sk_idle_q    <= 1'b0;
    end else begin
      if (in_take) sk_in_packet <= ~s_axis_tlast;
      sk_idle_q <= ~s_axis_tvalid & ~sk_in_packet;
    end
  end

  // ==========================================================================
  // Data
  // ==========================================================================
  // The spare register loads in every cycle in which the port is ready, when
  // it is empty anyway, so s_axis_tvalid drives control flops only.
  always @(posedge clk) begin
    if (sk_ready_q) begin
      sk_spare_data <= s_axis_tdata;
      sk_spare_last <= s_axis_tlast;
    end
    if (out_free) begin
      sk_out_data <= sk_spare_valid ? sk_spare_data : s_axis_tdata;
      sk_out_last <= sk_spare_valid ? sk_spare_last : s_axis_tlast;
    end
  end

  assign s_axis_tready = sk_ready_q;
  assign sk_valid      = sk_out_valid;
  assign sk_data       = sk_out_data;
  assign sk_last       = sk_out_last;
  assign sk_held       = s_axis_tvalid & ~sk_ready_q;
  assign sk_idle       = sk_idle_q;

endmodule
