// Raw capture lane fed whole rows

module hr_raw_lane_rows
  import hr_pkg::*;
  import hr_cube_writer_raw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input ingest_ctx_t [NumContexts-1:0]                  ctx_info,
    input logic        [NumContexts-1:0][RawCaptures-1:0] ctx_truncated,

    input logic  tap_valid,
    input lane_t tap,

    output logic                                      data_valid,
    input  logic                                      data_pop,
    output raw_entry_t                                data_entry,
    output logic       [$clog2(RawEntryDepth + 1)-1:0] data_fill,
    output logic                                      zero_valid,
    input  logic                                      zero_pop,
    output raw_entry_t                                zero_entry,
    output logic       [$clog2(RawEntryDepth + 1)-1:0] zero_fill,
    output logic                                      beat_valid,
    input  logic                                      beat_pop,
    output logic       [              AxiDataWidth-1:0] beat_data,
    output logic       [ $clog2(RawDataDepth + 1)-1:0] beat_fill,
    output logic                                      finish_truncate,
    output logic       [              ContextWidth-1:0] finish_truncate_ctx,
    output logic       [           RawCaptureWidth-1:0] finish_truncate_capture,
    output logic                                      item_truncate,
    output logic       [              ContextWidth-1:0] item_truncate_ctx,
    output logic       [           RawCaptureWidth-1:0] item_truncate_capture
);

  logic  accepted;
  logic  previous_valid_q;
  lane_t previous_q;
  logic  same_row;

  hr_cube_writer_raw_lane u_lane (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .flush                  (flush),
      .ctx_info               (ctx_info),
      .ctx_truncated          (ctx_truncated),
      .tap_valid              (tap_valid),
      .tap                    (tap),
      .data_valid             (data_valid),
      .data_pop               (data_pop),
      .data_entry             (data_entry),
      .data_fill              (data_fill),
      .zero_valid             (zero_valid),
      .zero_pop               (zero_pop),
      .zero_entry             (zero_entry),
      .zero_fill              (zero_fill),
      .beat_valid             (beat_valid),
      .beat_pop               (beat_pop),
      .beat_data              (beat_data),
      .beat_fill              (beat_fill),
      .finish_truncate        (finish_truncate),
      .finish_truncate_ctx    (finish_truncate_ctx),
      .finish_truncate_capture(finish_truncate_capture),
      .item_truncate          (item_truncate),
      .item_truncate_ctx      (item_truncate_ctx),
      .item_truncate_capture  (item_truncate_capture)
  );

  // Remember the last item taken, forgotten at a flush
  assign accepted = tap_valid && !flush;
  assign same_row = previous_valid_q && previous_q.kind == LaneSample && tap.kind == LaneSample &&
      tap.ctx == previous_q.ctx && tap.chirp == previous_q.chirp && tap.rx == previous_q.rx &&
      tap.capture == previous_q.capture && tap.index == previous_q.index + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
      previous_q       <= '0;
    end else if (flush) begin
      previous_valid_q <= 1'b0;
    end else if (accepted) begin
      previous_valid_q <= 1'b1;
      previous_q       <= tap;
    end
  end

  // Rows hold at least two samples and arrive whole and in order
  always_comb begin
    if (rst_n && accepted && previous_valid_q && previous_q.kind == LaneSample &&
        previous_q.index == '0) begin
      assume (same_row);
    end
    if (rst_n && accepted && tap.kind == LaneSample && tap.index != '0) begin
      assume (same_row);
    end
  end

endmodule
