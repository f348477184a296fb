// Write tag tracker

module hr_mem_port_tags
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [NumWriters-1:0]               inc_valid,
    input  logic [NumWriters-1:0][TagWidth-1:0] inc_tag,
    input  logic [NumWriters-1:0]               close_valid,
    input  logic [NumWriters-1:0][TagWidth-1:0] close_tag,
    input  logic [   NumTags-1:0]               open,
    input  logic                                response_valid,
    input  logic [  TagWidth-1:0]               response_tag,
    input  logic                                response_aborted,
    input  logic                                drop_valid,
    input  logic [  TagWidth-1:0]               drop_tag,
    output logic [   NumTags-1:0]               tag_readable,
    output logic                                report_answered
);

  localparam int unsigned IncWidth = $clog2(NumWriters + 1);

  logic [NumWriters-1:0]                    inc_valid_s1_q;
  logic [NumWriters-1:0][     TagWidth-1:0] inc_tag_s1_q;
  logic [NumWriters-1:0]                    close_valid_s1_q;
  logic [NumWriters-1:0][     TagWidth-1:0] close_tag_s1_q;
  logic [   NumTags-1:0][TagCountWidth-1:0] count_q;
  logic [   NumTags-1:0]                    closed_q;
  logic [   NumTags-1:0]                    readable_q;
  logic                                     answered_q;

  // Register command and close pulses alike
  // A close follows the command of the last write of its tag, so both take the same path and
  // the close can never overtake the count it depends on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_s1_q   <= '0;
      close_valid_s1_q <= '0;
    end else begin
      inc_valid_s1_q   <= inc_valid;
      close_valid_s1_q <= close_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int writer = 0; writer < NumWriters; writer++) begin
      if (inc_valid[writer]) begin
        inc_tag_s1_q[writer] <= inc_tag[writer];
      end
      if (close_valid[writer]) begin
        close_tag_s1_q[writer] <= close_tag[writer];
      end
    end
  end

  // Update every tag
  // An open takes effect at once so that the readable bit falls in the next cycle.
  for (genvar tag = 0; tag < NumTags; tag++) begin : g_tag
    logic [     IncWidth-1:0] inc_count;
    logic [              1:0] dec_count;
    logic                     close_hit;
    logic                     open_hit;
    logic [TagCountWidth-1:0] count_d;
    logic                     closed_d;

    always_comb begin
      inc_count = '0;
      close_hit = 1'b0;
      for (int writer = 0; writer < NumWriters; writer++) begin
        if (inc_valid_s1_q[writer] && inc_tag_s1_q[writer] == TagWidth'(tag)) begin
          inc_count = inc_count + 1'b1;
        end
        if (close_valid_s1_q[writer] && close_tag_s1_q[writer] == TagWidth'(tag)) begin
          close_hit = 1'b1;
        end
      end
    end

    assign dec_count = 2'(response_valid && response_tag == TagWidth'(tag)) +
        2'(drop_valid && drop_tag == TagWidth'(tag));
    assign open_hit = open[tag];
    assign count_d = count_q[tag] + TagCountWidth'(inc_count) - TagCountWidth'(dec_count);

    always_comb begin
      closed_d = closed_q[tag];
      if (open_hit) begin
        closed_d = 1'b0;
      end else if (close_hit) begin
        closed_d = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[tag]    <= '0;
        closed_q[tag]   <= 1'b0;
        readable_q[tag] <= 1'b0;
      end else begin
        count_q[tag]    <= count_d;
        closed_q[tag]   <= closed_d;
        readable_q[tag] <= closed_d && count_d == '0;
      end
    end
  end

  assign tag_readable = readable_q;

  // Remember whether the report tag's last response came back before the abort
  // A drop happens only during an abort, so it leaves the tag unanswered.
  logic report_response;
  logic report_drop;

  assign report_response = response_valid && response_tag == TagReport;
  assign report_drop = drop_valid && drop_tag == TagReport;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= 1'b0;
    end else if (report_response || report_drop) begin
      answered_q <= report_response && !response_aborted && !report_drop;
    end
  end

  assign report_answered = readable_q[TagReport] && answered_q;

endmodule
