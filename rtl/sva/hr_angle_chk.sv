// Angle engine checker

module hr_angle_chk
  import hr_pkg::*;
  import hr_angle_pkg::*;
#(
    parameter int unsigned AZIMUTH_LEN_MAX = 128,
    localparam int unsigned Log2AzimuthMax = $clog2(AZIMUTH_LEN_MAX),
    localparam int unsigned GridAddrWidth = Log2AzimuthMax + 1,
    localparam int unsigned SpectrumAddrWidth = Log2AzimuthMax + 2,
    localparam int unsigned KeyWidth = 1 + ElevationWidth + Log2AzimuthMax
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               start,
    input logic                               abort_active,
    input logic                               busy,
    input logic                               cfg_bank_va_cal,
    input logic                               cfg_bank_antenna,
    input logic                               det_valid,
    input logic                               det_ready,
    input detection_t                         det,
    input logic                               rd_cmd_valid,
    input logic                               rd_cmd_ready,
    input rd_cmd_t                            rd_cmd,
    input logic                               rd_beat_valid,
    input logic                               rd_beat_ready,
    input logic                               table_req_valid,
    input logic                               table_req_ready,
    input table_req_t                         table_req,
    input logic                               table_rsp_valid,
    input logic                               record_valid,
    input logic                               record_ready,
    input record_t                            record,
    input logic                               detections_end,
    input logic       [                  7:0] in_flight,
    input logic                               detection_done,
    // Gather
    input logic                               reserve,
    input logic       [         TagWidth-1:0] reserve_tag,
    input logic       [          NumTags-1:0] tag_readable,
    input logic       [  BurstBeatsWidth-1:0] reserve_beats,
    input logic       [  BeatCreditWidth-1:0] credit,
    input logic       [  BeatCreditWidth-1:0] beat_fill,
    input logic                               beat_pop,
    input logic                               info_push_ready,
    // Correction and grid
    input logic                               claim_valid,
    input logic                               claim_buffer,
    input logic       [                  1:0] grid_free,
    input logic       [                  1:0] grid_full,
    input logic                               acc_valid,
    input logic                               acc_buffer,
    input logic                               acc_read,
    input logic       [         KeyWidth-1:0] acc_read_key,
    input logic                               acc_write,
    input logic       [         KeyWidth-1:0] acc_write_key,
    input logic                               sweep_active,
    input logic                               feed_read_enable,
    input logic                               feed_read_buffer,
    input logic       [    GridAddrWidth-1:0] feed_read_address,
    input logic                               clear_write,
    input logic                               clear_buffer,
    input logic       [    GridAddrWidth-1:0] clear_address,
    // Azimuth, profile and spectrum
    input logic       [                  1:0] spectrum_free,
    input logic                               spectrum_write_enable,
    input logic       [SpectrumAddrWidth-1:0] spectrum_write_address,
    input logic                               spectrum_read_enable,
    input logic       [SpectrumAddrWidth-1:0] spectrum_read_address,
    input logic                               spectrum_release_valid,
    input logic                               spectrum_release_buffer,
    input logic                               partial_write_enable,
    input logic       [   Log2AzimuthMax-1:0] partial_write_address,
    input logic                               partial_read_enable,
    input logic       [   Log2AzimuthMax-1:0] partial_read_address,
    input logic                               profile_valid,
    input logic                               profile_ready,
    input logic                               profile_first,
    input logic                               profile_last,
    // Search, elevation and record
    input logic                               candidates_valid,
    input logic       [  AZIMUTH_LEN_MAX-1:0] candidates,
    input logic                               job_valid,
    input logic                               job_ready,
    input peak_job_t                          job,
    input logic                               item_valid,
    input logic                               item_ready,
    input peak_item_t                         item,
    input logic                               divided_valid,
    input logic                               record_push_ready,
    // Block scaling
    input logic                               exponent_push,
    input logic                               exponent_push_ready,
    input logic                               info_pop_valid,
    input logic                               exponent_pop_valid,
    input logic                               scaled_valid,
    input iq16_t                              scaled_sample,
    input logic                               turn_valid,
    input logic                               turn_saturated
);

  localparam int unsigned OutstandingWidth = 8;

  logic [OutstandingWidth-1:0] beats_owed_q;
  logic [                 3:0] table_owed_q;
  logic                        profile_open_q;
  logic                        stream_rst_n;
  logic                        stream_withdraw;
  logic                        abort_q;

  // Count read beats still owed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_owed_q   <= '0;
      profile_open_q <= 1'b0;
    end else begin
      beats_owed_q <= beats_owed_q + (reserve ? OutstandingWidth'(reserve_beats) : '0) -
          OutstandingWidth'(rd_beat_valid && rd_beat_ready);
      if (profile_valid && profile_ready) begin
        profile_open_q <= !profile_last;
      end
    end
  end

  // Count table responses still due, through aborts
  // The tables stay open during an abort, so a read taken in its last cycles is answered after it.
  // Only the block reset clears this count.
  always_ff @(posedge clk or negedge stream_rst_n) begin
    if (!stream_rst_n) begin
      table_owed_q <= '0;
    end else begin
      table_owed_q <= table_owed_q + 4'(table_req_valid && table_req_ready && !table_req.write) -
          4'(table_rsp_valid);
    end
  end

  // Check the handshakes with the shared stream checker
  // The reset of this checker also covers an abort, so the stream checkers get the block reset
  // back and excuse every abort cycle and the cycle after it through withdraw. A unit loads its
  // reset values at the edge that ends a single-cycle abort, when the abort is already low. The
  // read beats, table responses and end of detections are always taken, so they get only the
  // reset checks below.
  assign stream_rst_n = rst_n || abort_active;
  assign stream_withdraw = abort_active || abort_q;

  always_ff @(posedge clk) begin
    abort_q <= abort_active;
  end

  hr_stream_chk #(
      .WIDTH      ($bits(detection_t)),
      .RESET_READY(1'b1)
  ) u_det_stream_chk (
      .clk     (clk),
      .rst_n   (stream_rst_n),
      .valid   (det_valid),
      .ready   (det_ready),
      .data    (det),
      .withdraw(stream_withdraw)
  );

  hr_stream_chk #(
      .WIDTH      ($bits(rd_cmd_t)),
      .RESET_VALID(1'b1)
  ) u_rd_cmd_stream_chk (
      .clk     (clk),
      .rst_n   (stream_rst_n),
      .valid   (rd_cmd_valid),
      .ready   (rd_cmd_ready),
      .data    (rd_cmd),
      .withdraw(stream_withdraw)
  );

  hr_stream_chk #(
      .WIDTH      ($bits(table_req_t)),
      .RESET_READY(1'b1)
  ) u_table_req_stream_chk (
      .clk     (clk),
      .rst_n   (stream_rst_n),
      .valid   (table_req_valid),
      .ready   (table_req_ready),
      .data    (table_req),
      .withdraw(stream_withdraw)
  );

  hr_stream_chk #(
      .WIDTH      ($bits(record_t)),
      .RESET_VALID(1'b1)
  ) u_record_stream_chk (
      .clk     (clk),
      .rst_n   (stream_rst_n),
      .valid   (record_valid),
      .ready   (record_ready),
      .data    (record),
      .withdraw(stream_withdraw)
  );

  hr_stream_chk #(
      .WIDTH($bits(peak_job_t))
  ) u_job_stream_chk (
      .clk     (clk),
      .rst_n   (stream_rst_n),
      .valid   (job_valid),
      .ready   (job_ready),
      .data    (job),
      .withdraw(stream_withdraw)
  );

  hr_stream_chk #(
      .WIDTH($bits(peak_item_t))
  ) u_item_stream_chk (
      .clk     (clk),
      .rst_n   (stream_rst_n),
      .valid   (item_valid),
      .ready   (item_ready),
      .data    (item),
      .withdraw(stream_withdraw)
  );

  // Present no read beat and take none in block reset
  property p_beat_reset;
    @(posedge clk) !stream_rst_n |-> !rd_beat_valid && !rd_beat_ready;
  endproperty
  a_beat_reset :
  assert property (p_beat_reset)
  else $error("read beat in reset");

  // Answer no table read in block reset
  property p_table_rsp_reset;
    @(posedge clk) !stream_rst_n |-> !table_rsp_valid;
  endproperty
  a_table_rsp_reset :
  assert property (p_table_rsp_reset)
  else $error("table response in reset");

  // Signal no end of detections in reset or during an abort
  property p_end_reset;
    @(posedge clk) !rst_n |-> !detections_end;
  endproperty
  a_end_reset :
  assert property (p_end_reset)
  else $error("end of detections in reset or abort");

  // Keep each gather burst aligned and within one 4 KB page
  property p_rd_cmd_page;
    @(posedge clk) disable iff (!rst_n) rd_cmd_valid |->
        rd_cmd.address[4:0] == '0 &&
        (8'(rd_cmd.address[11:5]) + 8'(rd_cmd.beats_minus_one)) < 8'(PageBeats);
  endproperty
  a_rd_cmd_page :
  assert property (p_rd_cmd_page);

  // Gather only readable groups, with room for every beat
  property p_reserve_readable;
    @(posedge clk) disable iff (!rst_n) reserve |-> tag_readable[reserve_tag] && info_push_ready;
  endproperty
  a_reserve_readable :
  assert property (p_reserve_readable);

  property p_beat_room;
    @(posedge clk) disable iff (!rst_n) rd_beat_valid |-> rd_beat_ready && beats_owed_q != '0;
  endproperty
  a_beat_room :
  assert property (p_beat_room);

  property p_credit_balance;
    @(posedge clk) disable iff (!rst_n)
        32'(credit) + 32'(beat_fill) + 32'(beats_owed_q) == BeatFifoDepth;
  endproperty
  a_credit_balance :
  assert property (p_credit_balance);

  property p_beat_pop;
    @(posedge clk) disable iff (!rst_n) beat_pop |-> beat_fill != '0;
  endproperty
  a_beat_pop :
  assert property (p_beat_pop);

  // Fill only a claimed buffer, and claim only a cleared one
  property p_claim_free;
    @(posedge clk) disable iff (!rst_n) claim_valid |-> grid_free[claim_buffer] && !sweep_active;
  endproperty
  a_claim_free :
  assert property (p_claim_free);

  property p_acc_claimed;
    @(posedge clk) disable iff (!rst_n)
        acc_valid |-> !grid_free[acc_buffer] && !grid_full[acc_buffer];
  endproperty
  a_acc_claimed :
  assert property (p_acc_claimed);

  // Keep a grid word from being read and written in one cycle
  property p_acc_read_write;
    @(posedge clk) disable iff (!rst_n) acc_read && acc_write |-> acc_read_key != acc_write_key;
  endproperty
  a_acc_read_write :
  assert property (p_acc_read_write);

  property p_feed_clear;
    @(posedge clk) disable iff (!rst_n) feed_read_enable && clear_write &&
        feed_read_buffer == clear_buffer |-> feed_read_address != clear_address;
  endproperty
  a_feed_clear :
  assert property (p_feed_clear);

  // Keep the accumulation and the feed on different buffers
  property p_acc_read_buffer;
    @(posedge clk) disable iff (!rst_n) acc_read && feed_read_enable |->
        acc_read_key[KeyWidth-1] != feed_read_buffer;
  endproperty
  a_acc_read_buffer :
  assert property (p_acc_read_buffer);

  property p_acc_write_buffer;
    @(posedge clk) disable iff (!rst_n) acc_write && clear_write |->
        acc_write_key[KeyWidth-1] != clear_buffer;
  endproperty
  a_acc_write_buffer :
  assert property (p_acc_write_buffer);

  property p_sweep_alone;
    @(posedge clk) disable iff (!rst_n)
        sweep_active |-> !acc_valid && !feed_read_enable && !clear_write;
  endproperty
  a_sweep_alone :
  assert property (p_sweep_alone);

  // Write a spectrum buffer only while it is claimed, never the one being read
  property p_spectrum_claimed;
    @(posedge clk) disable iff (!rst_n)
        spectrum_write_enable |-> !spectrum_free[spectrum_write_address[SpectrumAddrWidth-1]];
  endproperty
  a_spectrum_claimed :
  assert property (p_spectrum_claimed);

  property p_spectrum_apart;
    @(posedge clk) disable iff (!rst_n) spectrum_write_enable && spectrum_read_enable |->
        spectrum_write_address[SpectrumAddrWidth-1] != spectrum_read_address[SpectrumAddrWidth-1];
  endproperty
  a_spectrum_apart :
  assert property (p_spectrum_apart);

  property p_spectrum_release;
    @(posedge clk) disable iff (!rst_n)
        spectrum_release_valid |-> !spectrum_free[spectrum_release_buffer];
  endproperty
  a_spectrum_release :
  assert property (p_spectrum_release);

  property p_partial_apart;
    @(posedge clk) disable iff (!rst_n) partial_write_enable && partial_read_enable |->
        partial_write_address != partial_read_address;
  endproperty
  a_partial_apart :
  assert property (p_partial_apart);

  // Hand over each profile from its first bin to its last
  property p_profile_framing;
    @(posedge clk) disable iff (!rst_n)
        profile_valid && profile_ready |-> profile_first == !profile_open_q;
  endproperty
  a_profile_framing :
  assert property (p_profile_framing);

  property p_profile_taken;
    @(posedge clk) disable iff (!rst_n) profile_valid |-> profile_ready;
  endproperty
  a_profile_taken :
  assert property (p_profile_taken);

  // Keep local peaks apart, which the first level of the search tree relies on
  localparam logic [AZIMUTH_LEN_MAX-1:0] EvenBins = {(AZIMUTH_LEN_MAX / 2) {2'b01}};

  property p_candidates_apart;
    @(posedge clk) disable iff (!rst_n)
        candidates_valid |-> (candidates & (candidates >> 1) & EvenBins) == '0;
  endproperty
  a_candidates_apart :
  assert property (p_candidates_apart);

  // Give every record room in the output buffer
  property p_record_room;
    @(posedge clk) disable iff (!rst_n) divided_valid |-> record_push_ready;
  endproperty
  a_record_room :
  assert property (p_record_room);

  // Answer every table read once, aborts included
  property p_table_answer;
    @(posedge clk) disable iff (!stream_rst_n) table_rsp_valid |-> table_owed_q != '0;
  endproperty
  a_table_answer :
  assert property (p_table_answer);

  // Expect no write to a bank that the running frame uses
  property p_table_bank_locked;
    @(posedge clk) disable iff (!rst_n) table_req_valid && table_req.write && busy |->
        !(table_req.table_id == TableVaCal && table_req.bank == cfg_bank_va_cal) &&
        !(table_req.table_id == TableAntenna && table_req.bank == cfg_bank_antenna);
  endproperty
  a_table_bank_locked :
  assert property (p_table_bank_locked);

  // Start only when idle, take detections only within a frame
  property p_start_idle;
    @(posedge clk) disable iff (!rst_n) start |-> !busy;
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  property p_det_in_frame;
    @(posedge clk) disable iff (!rst_n) det_valid && det_ready |-> busy || start;
  endproperty
  a_det_in_frame :
  assert property (p_det_in_frame);

  // End once per frame, after the last record

  property p_end_empty;
    @(posedge clk) disable iff (!rst_n) detections_end |-> in_flight == '0 && !record_valid;
  endproperty
  a_end_empty :
  assert property (p_end_empty);

  property p_end_pulse;
    @(posedge clk) disable iff (!rst_n) detections_end |=> !detections_end;
  endproperty
  a_end_pulse :
  assert property (p_end_pulse);

  property p_done_counted;
    @(posedge clk) disable iff (!rst_n) detection_done |-> in_flight != '0;
  endproperty
  a_done_counted :
  assert property (p_done_counted);

  // Queue an exponent only beside its detection, and never one without room
  property p_exponent_room;
    @(posedge clk) disable iff (!rst_n) exponent_push |-> exponent_push_ready;
  endproperty
  a_exponent_room :
  assert property (p_exponent_room);

  property p_exponent_behind_info;
    @(posedge clk) disable iff (!rst_n) exponent_pop_valid |-> info_pop_valid;
  endproperty
  a_exponent_behind_info :
  assert property (p_exponent_behind_info);

  // Keep every scaled part within 2**14, so the phase correction never clamps
  property p_scaled_range;
    @(posedge clk) disable iff (!rst_n) scaled_valid |->
        scaled_sample.i >= -16'sd16384 && scaled_sample.i <= 16'sd16384 &&
        scaled_sample.q >= -16'sd16384 && scaled_sample.q <= 16'sd16384;
  endproperty
  a_scaled_range :
  assert property (p_scaled_range);

  property p_turn_unclamped;
    @(posedge clk) disable iff (!rst_n) turn_valid |-> !turn_saturated;
  endproperty
  a_turn_unclamped :
  assert property (p_turn_unclamped);

endmodule
