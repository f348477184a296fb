// Aligner close cover points

module hr_aligner_builder_cover (
    input logic clk,
    input logic rst_n,
    input logic close_fire,
    input logic close_opened,
    input logic close_ended,
    input logic close_timer_expired,
    input logic close_cut_set,
    input logic frame_expired
);

  logic close_by_header;

  assign close_by_header = close_opened && close_ended || close_cut_set;

  // An opened chirp closed by its chirp timer
  c_chirp_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
                  close_fire && close_opened && close_timer_expired && !close_by_header &&
                  !frame_expired);

  // An opened chirp closed by a later chirp that needs its slot
  c_later_chirp_close :
  cover property (@(posedge clk) disable iff (!rst_n)
                  close_fire && close_opened && close_timer_expired && close_cut_set &&
                  !close_ended && !frame_expired);

  // A chirp closed by the frame-end timer
  c_frame_end_close :
  cover property (@(posedge clk) disable iff (!rst_n)
                  close_fire && frame_expired && !close_by_header);

endmodule
