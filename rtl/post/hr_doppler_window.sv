// Doppler window table

module hr_doppler_window
  import hr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          table_req_valid,
    output logic                          table_req_ready,
    // Requests arrive decoded to this table, so the table field is not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  table_req_t                    table_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          table_rsp_valid,
    output logic       [ApbDataWidth-1:0] table_rsp_data,
    input  logic                          cfg_bank,
    input  logic                          feeder_read_enable,
    input  logic       [DopplerWidth-1:0] feeder_read_index,
    input  logic                          feeder_read_hold,
    output logic                          window_feeder_blocked,
    output logic       [ SampleWidth-1:0] window_feeder_value
);

  localparam int unsigned Entries = DopplerLenMax;
  localparam int unsigned Banks = 2;

  logic                    table_read;
  logic                    table_write;
  logic                    table_read_grant;
  logic                    awake_q;
  logic                    table_bank_q;
  logic                    rsp_pending_q;
  logic                    rsp_valid_q;
  logic [ApbDataWidth-1:0] rsp_data_q;
  logic [ SampleWidth-1:0] bank_read_data   [Banks];

  // Give table reads the read port between feeder reads
  // The feeder stops issuing while a read waits, and the grant also waits while a feeder read
  // is held at the RAM output, because a table read would overwrite it.
  assign table_read = awake_q && table_req_valid && !table_req.write;
  assign table_write = awake_q && table_req_valid && table_req.write;
  assign table_read_grant = table_read && !feeder_read_hold;
  assign table_req_ready = awake_q && (table_req.write || !feeder_read_hold);
  assign window_feeder_blocked = table_read;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic                    write_enable;
    logic                    read_enable;
    logic [DopplerWidth-1:0] read_index;

    assign write_enable = table_write && table_req.bank == 1'(bank);
    assign read_enable = (table_read_grant && table_req.bank == 1'(bank)) ||
        (feeder_read_enable && cfg_bank == 1'(bank));
    assign read_index = table_read_grant ? DopplerWidth'(table_req.index) : feeder_read_index;

    hr_ram_1r1w #(
        .WIDTH(SampleWidth),
        .DEPTH(Entries)
    ) u_ram (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(DopplerWidth'(table_req.index)),
        .write_data   (table_req.data[SampleWidth-1:0]),
        .read_enable  (read_enable),
        .read_address (read_index),
        .read_data    (bank_read_data[bank])
    );
  end

  assign window_feeder_value = bank_read_data[cfg_bank];

  // Return table reads two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q       <= 1'b0;
      rsp_pending_q <= 1'b0;
      rsp_valid_q   <= 1'b0;
    end else begin
      awake_q       <= 1'b1;
      rsp_pending_q <= table_read_grant;
      rsp_valid_q   <= rsp_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (table_read_grant) begin
      table_bank_q <= table_req.bank;
    end
    if (rsp_pending_q) begin
      rsp_data_q <= ApbDataWidth'(bank_read_data[table_bank_q]);
    end
  end

  assign table_rsp_valid = rsp_valid_q;
  assign table_rsp_data  = rsp_data_q;

endmodule
