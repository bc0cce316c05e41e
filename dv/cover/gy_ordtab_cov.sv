// =============================================================================
// gy_ordtab_cov.sv : cover points of gy_ordtab
// =============================================================================

module gy_ordtab_cov
  import gy_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic        [BANKS-1:0] ord_evt_valid,
    input gy_ord_evt_t [BANKS-1:0] ord_evt
);

  // ---- Order event kinds -----------------------------------------------------

  logic [7:0] kind_seen;

  always_comb begin
    kind_seen = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (ord_evt_valid[b]) begin
        kind_seen[ord_evt[b].kind] = 1'b1;
      end
    end
  end

  c_event_ack :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[GY_OEVT_ACK]);

  c_event_fill :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[GY_OEVT_FILL]);

  c_event_reject :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[GY_OEVT_REJECT]);

  c_event_cancel_ack :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[GY_OEVT_CANCEL_ACK]);

  c_event_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[GY_OEVT_REPLACED]);

  c_event_lost :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[GY_OEVT_LOST]);

  c_event_overfill :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[GY_OEVT_OVERFILL]);

  c_event_unknown_id :
  cover property (@(posedge clk) disable iff (!rst_n) kind_seen[GY_OEVT_UNKNOWN_ID]);

endmodule

bind gy_ordtab gy_ordtab_cov #(.BANKS(BANKS)) u_ordtab_cov (.*);
