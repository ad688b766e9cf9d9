// Open-loop trace of one datapath stage against the model's stage.
module dh_tb_stage
  import dh_pkg::*;
#(
    parameter int STAGE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_in_valid,
    input tok_t i_in_tok,
    input logic i_out_valid,
    input tok_t i_out_tok
);

  import "DPI-C" function void dh_dpi_stage_push(
    input int stage,
    input int chan,
    input int epoch,
    input int re,
    input int im
  );
  import "DPI-C" function int dh_dpi_stage_compare(
    input int stage,
    input int chan,
    input int epoch,
    input int re,
    input int im
  );
  import "DPI-C" function void dh_dpi_stage_slot_end(
    input int stage,
    input int chan,
    input int epoch
  );
  import "DPI-C" function int dh_dpi_stage_report(
    input int  stage,
    input real limit_db
  );

  bit enable = 0;
  int inputs = 0;
  int outputs = 0;
  int overflows = 0;

  function automatic int report(real limit_db);
    return enable ? dh_dpi_stage_report(STAGE, limit_db) : 0;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && enable) begin
      if (i_in_valid && i_in_tok.data_valid) begin
        dh_dpi_stage_push(STAGE, int'(i_in_tok.hdr.chan), int'(i_in_tok.hdr.epoch),
                          int'(i_in_tok.data.re), int'(i_in_tok.data.im));
        inputs++;
      end
      if (i_in_valid && i_in_tok.hdr.last)
        dh_dpi_stage_slot_end(STAGE, int'(i_in_tok.hdr.chan), int'(i_in_tok.hdr.epoch));
      if (i_out_valid && i_out_tok.data_valid) begin
        if (dh_dpi_stage_compare(
                STAGE,
                int'(i_out_tok.hdr.chan),
                int'(i_out_tok.hdr.epoch),
                int'(i_out_tok.data.re),
                int'(i_out_tok.data.im)
            ) == 0)
          overflows++;
        outputs++;
      end
    end
  end

endmodule
