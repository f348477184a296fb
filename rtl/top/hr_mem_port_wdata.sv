// Write data channel

module hr_mem_port_wdata
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
#(
    parameter int unsigned ORDER_DEPTH = 4
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        order_valid,
    output logic                                        order_ready,
    input  order_t                                      order,
    input  logic   [  NumWriters-1:0]                   beat_valid,
    input  logic   [  NumWriters-1:0][AxiDataWidth-1:0] beat_data,
    output logic   [  NumWriters-1:0]                   beat_take,
    output logic                                        w_burst_done,
    output logic                                        busy,
    output logic   [AxiDataWidth-1:0]                   m_axi_wdata,
    output logic   [AxiStrbWidth-1:0]                   m_axi_wstrb,
    output logic                                        m_axi_wlast,
    output logic                                        m_axi_wvalid,
    input  logic                                        m_axi_wready
);

  localparam int unsigned OrderCountWidth = $clog2(ORDER_DEPTH + 1);

  logic                          head_valid;
  order_t                        head;
  logic                          head_done;
  logic    [OrderCountWidth-1:0] order_fill;
  logic    [ BeatIndexWidth-1:0] beat_count_q;
  logic                          head_last;
  logic                          move;
  logic                          w_in_ready;
  w_beat_t                       w_in;
  w_beat_t                       w_out;

  // Queue granted bursts in address order
  hr_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(order_valid),
      .push_ready(order_ready),
      .push_data (order),
      .pop_valid (head_valid),
      .pop_ready (head_done),
      .pop_data  (head),
      .fill_count(order_fill)
  );

  // Move one beat of the head burst
  // A dropped burst drains its beats without waiting for the data channel.
  assign move = head_valid && beat_valid[head.writer] && (head.drop || w_in_ready);
  assign head_last = beat_count_q == head.beats_minus_one;
  assign head_done = move && head_last;

  always_comb begin
    beat_take = '0;
    beat_take[head.writer] = move;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (move) begin
      beat_count_q <= head_last ? '0 : beat_count_q + 1'b1;
    end
  end

  // Drive the data channel
  assign w_in.data = beat_data[head.writer];
  assign w_in.last = head_last;

  hr_skid #(
      .WIDTH($bits(w_beat_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (move && !head.drop),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata = w_out.data;
  // Hold the last flag low without a beat, because the skid data has no reset
  assign m_axi_wlast = m_axi_wvalid && w_out.last;
  assign m_axi_wstrb = '1;
  assign w_burst_done = m_axi_wvalid && m_axi_wready && w_out.last;
  assign busy = order_fill != '0 || m_axi_wvalid;

endmodule
