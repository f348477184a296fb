// Cube writer

module hr_cube_writer #(
    parameter int unsigned KEPT_BINS_MAX = 512
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input hr_pkg::ingest_ctx_t [hr_pkg::NumContexts-1:0] ctx_info,

    input  logic               [hr_pkg::NumLanes-1:0] range_in_valid,
    output logic               [hr_pkg::NumLanes-1:0] range_in_ready,
    input  hr_pkg::range_out_t [hr_pkg::NumLanes-1:0] range_in,

    output logic             wr_cmd_valid,
    input  logic             wr_cmd_ready,
    output hr_pkg::wr_cmd_t  wr_cmd,
    output logic             wr_beat_valid,
    input  logic             wr_beat_ready,
    output hr_pkg::wr_beat_t wr_beat,

    output logic                            tag_close_valid,
    output logic [    hr_pkg::TagWidth-1:0] tag_close_tag,
    output logic [hr_pkg::ContextWidth-1:0] tag_close_ctx,

    output logic [hr_pkg::NumLanes-1:0]                           saturation,
    output logic [hr_pkg::NumLanes-1:0][hr_pkg::ContextWidth-1:0] saturation_ctx,
    output logic                                                  lanes_idle,

    // Raw capture from the readout lanes
    input  logic             [hr_pkg::NumLanes-1:0] raw_tap_valid,
    input  hr_pkg::lane_t    [hr_pkg::NumLanes-1:0] raw_tap,
    output logic                                    raw_wr_cmd_valid,
    input  logic                                    raw_wr_cmd_ready,
    output hr_pkg::wr_cmd_t                         raw_wr_cmd,
    output logic                                    raw_wr_beat_valid,
    input  logic                                    raw_wr_beat_ready,
    output hr_pkg::wr_beat_t                        raw_wr_beat,
    output logic                                    raw_tag_close_valid,
    output logic             [hr_pkg::TagWidth-1:0] raw_tag_close_tag,
    output logic             [                15:0] raw_incomplete,
    output logic                                    raw_incomplete_event,
    output logic             [                 1:0] raw_buffer_incomplete
);

  import hr_pkg::*;

  localparam int unsigned OrderDepth = 4;

  // Command or tag close, in issue order
  typedef struct packed {
    logic close;
    logic drop;
    logic [ContextWidth-1:0] ctx;
    wr_cmd_t cmd;
  } issue_t;

  // Beat order entry
  typedef struct packed {
    logic drop;
    logic path;
  } order_t;

  logic     [            NumLanes-1:0]                   path_cmd_valid;
  logic     [            NumLanes-1:0]                   path_cmd_ready;
  logic     [            NumLanes-1:0]                   path_cmd_end_frame;
  logic     [            NumLanes-1:0][ContextWidth-1:0] path_cmd_ctx;
  wr_cmd_t  [            NumLanes-1:0]                   path_cmd;
  logic     [            NumLanes-1:0]                   path_beat_valid;
  logic     [            NumLanes-1:0]                   path_beat_ready;
  wr_beat_t [            NumLanes-1:0]                   path_beat;

  logic     [            NumLanes-1:0][ NumContexts-1:0] end_frame_seen_q;
  logic     [         NumContexts-1:0]                   close_due;
  logic                                                  close_push;
  logic     [        ContextWidth-1:0]                   close_ctx;
  logic     [            NumLanes-1:0]                   end_frame_take;
  logic     [            NumLanes-1:0]                   row_request;
  logic     [            NumLanes-1:0]                   grant;
  logic                                                  favour_q;

  logic                                                  issue_in_valid;
  logic                                                  issue_in_ready;
  issue_t                                                issue_in;
  logic                                                  issue_out_valid;
  logic                                                  issue_out_ready;
  issue_t                                                issue_out;

  logic                                                  order_push_ready;
  logic                                                  order_valid;
  order_t                                                order_head;
  logic                                                  order_path;
  logic                                                  order_drop;
  logic                                                  row_drop;
  logic                                                  beat_take;
  logic     [$clog2(OrderDepth+1)-1:0]                   order_fill;
  logic     [            NumLanes-1:0]                   path_idle;
  logic                                                  raw_idle;

  // Register the flush
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  logic                                                  flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  // Run one path per lane
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_path
    hr_cube_writer_path #(
        .KEPT_BINS_MAX(KEPT_BINS_MAX)
    ) u_path (
        .clk              (clk),
        .rst_n            (rst_n),
        .flush            (flush_q),
        .ctx_info         (ctx_info),
        .range_in_valid   (range_in_valid[lane]),
        .range_in_ready   (range_in_ready[lane]),
        .range_in         (range_in[lane]),
        .row_cmd_valid    (path_cmd_valid[lane]),
        .row_cmd_ready    (path_cmd_ready[lane]),
        .row_cmd_end_frame(path_cmd_end_frame[lane]),
        .row_cmd_ctx      (path_cmd_ctx[lane]),
        .row_cmd          (path_cmd[lane]),
        .row_beat_valid   (path_beat_valid[lane]),
        .row_beat_ready   (path_beat_ready[lane]),
        .row_beat         (path_beat[lane]),
        .saturation       (saturation[lane]),
        .saturation_ctx   (saturation_ctx[lane]),
        .idle             (path_idle[lane])
    );
  end

  // Close a context once both lanes have passed its end of frame
  always_comb begin
    close_due = '1;
    for (int lane = 0; lane < NumLanes; lane++) begin
      close_due = close_due & end_frame_seen_q[lane];
    end
  end

  assign close_ctx  = close_due[0] ? ContextWidth'(0) : ContextWidth'(1);
  assign close_push = (close_due != '0) && issue_in_ready && !flush_q;

  // Take end-of-frame entries at once and grant rows in turn
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      end_frame_take[lane] = path_cmd_valid[lane] && path_cmd_end_frame[lane];
      row_request[lane] = path_cmd_valid[lane] && !path_cmd_end_frame[lane];
    end
    grant = '0;
    if (!close_push && issue_in_ready && order_push_ready) begin
      if (row_request[favour_q]) begin
        grant[favour_q] = 1'b1;
      end else if (row_request[!favour_q]) begin
        grant[!favour_q] = 1'b1;
      end
    end
    path_cmd_ready = end_frame_take | grant;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_frame_seen_q <= '0;
      favour_q         <= 1'b0;
    end else if (flush_q) begin
      // A flush forgets the frame ends it drops, so no tag of an aborted frame is closed
      end_frame_seen_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (end_frame_take[lane]) begin
          end_frame_seen_q[lane][path_cmd_ctx[lane]] <= 1'b1;
        end
        if (close_push) begin
          end_frame_seen_q[lane][close_ctx] <= 1'b0;
        end
      end
      if (grant != '0) begin
        favour_q <= grant[0];
      end
    end
  end

  // Queue commands and closes for the memory port
  // Rows of a context that is no longer open, or that arrive during an abort, belong to an aborted
  // frame, so they are dropped here instead of being written after the abort ends.
  assign row_drop = flush_q || !ctx_info[path_cmd_ctx[grant[1]]].open;

  always_comb begin
    issue_in_valid = close_push || (grant != '0);
    issue_in.close = close_push;
    issue_in.drop  = !close_push && row_drop;
    if (close_push) begin
      issue_in.ctx = close_ctx;
      issue_in.cmd.address = '0;
      issue_in.cmd.beats_minus_one = '0;
      issue_in.cmd.tag = ctx_info[close_ctx].cube_tag;
    end else begin
      issue_in.ctx = path_cmd_ctx[grant[1]];
      issue_in.cmd = path_cmd[grant[1]];
    end
  end

  hr_skid #(
      .WIDTH($bits(issue_t))
  ) u_issue_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue_in_valid),
      .in_ready (issue_in_ready),
      .in_data  (issue_in),
      .out_valid(issue_out_valid),
      .out_ready(issue_out_ready),
      .out_data (issue_out)
  );

  assign wr_cmd_valid = issue_out_valid && !issue_out.close && !issue_out.drop;
  assign wr_cmd = issue_out.cmd;
  assign issue_out_ready = issue_out.close || issue_out.drop || wr_cmd_ready;
  assign tag_close_valid = issue_out_valid && issue_out.close;
  assign tag_close_tag = issue_out.cmd.tag;

  // Hold the closing context at zero without a close, because the skid data has no reset
  assign tag_close_ctx = tag_close_valid ? issue_out.ctx : '0;

  // Send beats in command order
  hr_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(OrderDepth)
  ) u_order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(grant != '0),
      .push_ready(order_push_ready),
      .push_data ({row_drop, grant[1]}),
      .pop_valid (order_valid),
      .pop_ready (beat_take && path_beat[order_path].last),
      .pop_data  (order_head),
      .fill_count(order_fill)
  );

  assign order_path = order_head.path;
  assign order_drop = order_head.drop;
  assign wr_beat_valid = order_valid && !order_drop && path_beat_valid[order_path];
  assign wr_beat = path_beat[order_path];
  assign beat_take = order_valid && path_beat_valid[order_path] && (order_drop || wr_beat_ready);

  always_comb begin
    path_beat_ready = '0;
    path_beat_ready[order_path] = order_valid && (order_drop || wr_beat_ready);
  end

  // Write the raw capture through its own writer
  hr_cube_writer_raw u_raw (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush_q),
      .ctx_info         (ctx_info),
      .tap_valid        (raw_tap_valid),
      .tap              (raw_tap),
      .wr_cmd_valid     (raw_wr_cmd_valid),
      .wr_cmd_ready     (raw_wr_cmd_ready),
      .wr_cmd           (raw_wr_cmd),
      .wr_beat_valid    (raw_wr_beat_valid),
      .wr_beat_ready    (raw_wr_beat_ready),
      .wr_beat          (raw_wr_beat),
      .tag_close_valid  (raw_tag_close_valid),
      .tag_close_tag    (raw_tag_close_tag),
      .incomplete       (raw_incomplete),
      .incomplete_event (raw_incomplete_event),
      .buffer_incomplete(raw_buffer_incomplete),
      .idle             (raw_idle)
  );

  // Report empty lanes, so that an abort can end once nothing of its frames is left
  assign lanes_idle = (&path_idle) && !issue_out_valid && (order_fill == '0) && raw_idle;

endmodule
