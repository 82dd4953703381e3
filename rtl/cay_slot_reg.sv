// Update slot register of one table group

`include "cay_assert.svh"

module cay_slot_reg
  import cay_acl_pkg::*;
#(
    parameter int unsigned DataBits = SlotDataBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // From the update engine, in the cycle a command is popped
    input logic                         load_i,
    input cay_slot_ctl_t                ctl_i,
    input logic          [DataBits-1:0] data_i,

    // Held slot, beside the tables of this group
    output cay_slot_ctl_t                ctl_o,
    output logic          [DataBits-1:0] data_o
);

  logic                             load_clk;
  cay_slot_op_e                     op_q;
  cay_table_e                       table_q;
  logic                             clear_q;
  logic                             epoch_q;
  logic         [CmdIndexWidth-1:0] index_q;
  logic         [     DataBits-1:0] data_q;

  // Gate the held fields instead of a hold mux
  cay_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (load_i),
      .test_en_i(test_en_i),
      .clk_o    (load_clk)
  );

  // Load target, index and data with each command. Keep every copy, or
  // synthesis merges the copies of one unit back into one register.
  (* keep *)
  always_ff @(posedge load_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= TableClass;
      clear_q <= 1'b0;
      epoch_q <= 1'b0;
      index_q <= '0;
      data_q  <= '0;
    end else begin
      table_q <= ctl_i.table_id;
      clear_q <= ctl_i.clear;
      epoch_q <= ctl_i.epoch;
      index_q <= ctl_i.index;
      data_q  <= data_i;
    end
  end

  // Follow the engine's operation every cycle
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= SlotIdle;
    end else begin
      op_q <= ctl_i.op;
    end
  end

  assign ctl_o.op       = op_q;
  assign ctl_o.table_id = table_q;
  assign ctl_o.clear    = clear_q;
  assign ctl_o.epoch    = epoch_q;
  assign ctl_o.index    = index_q;
  assign data_o         = data_q;

  // Check loads and holds
  `CAY_ASSERT_KNOWN(LoadKnown_A, load_i)
  `CAY_ASSERT(LoadTakesCommand_A, load_i |=> (ctl_o.table_id == $past(ctl_i.table_id)
                                  ) && (ctl_o.index == $past(ctl_i.index)) && (data_o == $past
                                  (data_i)))
  `CAY_ASSERT(HeldWithoutLoad_A, !load_i && !test_en_i |=> $stable({table_q, clear_q, epoch_q,
                                                                    index_q, data_q}))
  `CAY_ASSERT(StartOnlyWithLoad_A, (op_q == SlotIdle) && (ctl_i.op != SlotIdle) |-> load_i)

endmodule
