// Register block testbench top

module hr_regs_tb
  import hr_pkg::*;
#(
    parameter int unsigned RANGE_LEN_MAX   = 1024,
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned TX_MAX          = 12
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic [     ApbAddrWidth-1:0] paddr,
    input  logic [     ApbDataWidth-1:0] pwdata,
    input  logic [                  3:0] pstrb,
    input  logic [                  2:0] pprot,
    output logic [     ApbDataWidth-1:0] prdata,
    output logic                         pready,
    output logic                         pslverr,
    output logic                         ctrl_enable,
    output logic                         abort_request,
    output logic [ FrameNumberWidth-1:0] expected_frame,
    output logic [                  7:0] status_mask,
    output logic [    AxiAddrWidth-1:12] cube_a_base,
    output logic [    AxiAddrWidth-1:12] cube_b_base,
    output logic [    AxiAddrWidth-1:12] spare_base,
    output logic [                 15:0] mem_write_weights,
    output logic [                 15:0] mem_read_weights,
    output logic [                  5:0] mem_ingest_slots,
    output logic [                  4:0] skew_shift,
    output logic [                  2:0] ring_producer,
    output logic [RingEntries*16*32-1:0] desc_words,
    input  logic                         seq_abort_active,
    input  logic                         seq_abort_done,
    input  logic [                  2:0] seq_ring_consumer,
    input  logic [ FrameNumberWidth-1:0] seq_frame_number,
    input  logic [                  3:0] seq_buffer_owner,
    input  logic [                  1:0] seq_ctx_open,
    input  logic [                  9:0] seq_locked_banks,
    input  logic [                 15:0] raw_incomplete,
    input  logic [                  9:0] irq_set,
    output logic                         irq_frame_done,
    output logic                         irq_error,
    input  logic [             29*8-1:0] counter_step,
    input  logic [                 15:0] window_generation,
    input  logic [                 15:0] crc_log_pointer,
    input  logic [                 19:0] arrival_pointer,
    input  logic [                 27:0] skid_high_water,
    output logic [                  3:0] log_read_index,
    output logic [                  4:0] table_req_valid,
    input  logic [                  4:0] table_req_ready,
    output logic [                  2:0] table_req_table,
    output logic                         table_req_bank,
    output logic                         table_req_write,
    output logic [                  9:0] table_req_index,
    output logic [                 31:0] table_req_data,
    input  logic [                  4:0] table_rsp_valid,
    input  logic [             5*32-1:0] table_rsp_data
);

  // Log and histogram sources, read one cycle after the index as the units do
  logic [NumMmic-1:0][ApbDataWidth-1:0] crc_data_q;
  logic [NumMmic-1:0][ApbDataWidth-1:0] arrival_data_q;
  logic [NumMmic-1:0][ApbDataWidth-1:0] histogram_data_q;

  function automatic logic [31:0] window_word(input logic [15:0] generation, input int window,
                                              input int port, input logic [3:0] index);
    return {generation[7:0], 4'(window), 4'(port), index, 12'hA5C};
  endfunction

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumMmic; port++) begin
      crc_data_q[port]       <= window_word(window_generation, 2, port, log_read_index);
      arrival_data_q[port]   <= window_word(window_generation, 3, port, log_read_index);
      histogram_data_q[port] <= window_word(window_generation, 4, port, log_read_index);
    end
  end

  table_req_t table_req;
  owner_e [1:0] owner;
  logic [RingEntries-1:0][15:0][ApbDataWidth-1:0] words;

  assign owner = seq_buffer_owner;

  hr_regs #(
      .RANGE_LEN_MAX  (RANGE_LEN_MAX),
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX),
      .TX_MAX         (TX_MAX)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .ctrl_enable      (ctrl_enable),
      .abort_request    (abort_request),
      .expected_frame   (expected_frame),
      .status_mask      (status_mask),
      .cube_a_base      (cube_a_base),
      .cube_b_base      (cube_b_base),
      .spare_base       (spare_base),
      .mem_write_weights(mem_write_weights),
      .mem_read_weights (mem_read_weights),
      .mem_ingest_slots (mem_ingest_slots),
      .skew_shift       (skew_shift),
      .ring_producer    (ring_producer),
      .desc_words       (words),
      .seq_abort_active (seq_abort_active),
      .seq_abort_done   (seq_abort_done),
      .seq_ring_consumer(seq_ring_consumer),
      .seq_frame_number (seq_frame_number),
      .seq_buffer_owner (owner),
      .seq_ctx_open     (seq_ctx_open),
      .seq_locked_banks (seq_locked_banks),
      .raw_incomplete   (raw_incomplete),
      .irq_set          (irq_set),
      .irq_frame_done   (irq_frame_done),
      .irq_error        (irq_error),
      .counter_step     (counter_step),
      .log_read_index   (log_read_index),
      .crc_log_read_data(crc_data_q),
      .crc_log_pointer  (crc_log_pointer),
      .arrival_data     (arrival_data_q),
      .arrival_pointer  (arrival_pointer),
      .histogram_data   (histogram_data_q),
      .skid_high_water  (skid_high_water),
      .table_req_valid  (table_req_valid),
      .table_req_ready  (table_req_ready),
      .table_req        (table_req),
      .table_rsp_valid  (table_rsp_valid),
      .table_rsp_data   (table_rsp_data)
  );

  assign desc_words      = words;
  assign table_req_table = table_req.table_id;
  assign table_req_bank  = table_req.bank;
  assign table_req_write = table_req.write;
  assign table_req_index = table_req.index;
  assign table_req_data  = table_req.data;

endmodule
