// Port range encoder

`include "cay_assert.svh"

module cay_port_range
  import cay_acl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               test_en_i,
    input  logic                               epoch_i,
    input  cay_range_req_t                     req_i,
    output logic           [   RangeCount-1:0] src_range_o,
    output logic           [   RangeCount-1:0] dst_range_o,
    input  logic                               slot_load_i,
    input  cay_slot_ctl_t                      slot_ctl_i,
    input  logic           [RangeSlotBits-1:0] slot_data_i,
    input  logic                               retire_i,
    output logic                               rd_valid_o,
    output logic           [RangeReadBits-1:0] rd_data_o
);

  localparam int unsigned CopyCount = EpochCount;
  localparam int unsigned FieldCount = 2;
  localparam int unsigned FieldSrc = 0;
  localparam int unsigned FieldDst = 1;
  localparam int unsigned RangeIndexWidth = $clog2(RangeCount);

  cay_range_t    [     FieldCount-1:0][ CopyCount-1:0][RangeCount-1:0] range_q;
  logic          [     FieldCount-1:0][ PortWidth-1:0]                 port;
  logic          [     FieldCount-1:0][RangeCount-1:0]                 match_d;
  logic          [     FieldCount-1:0][RangeCount-1:0]                 match_q;
  logic          [     FieldCount-1:0][RangeCount-1:0]                 vector_q;
  logic                                                                range_slot;
  logic                                                                range_write;
  logic                                                                range_read;
  logic                                                                slot_field;
  logic          [RangeIndexWidth-1:0]                                 range_index;
  cay_range_t                                                          range_image;
  logic                                                                rd_valid_q;
  cay_range_t                                                          rd_image_q;
  cay_slot_ctl_t                                                       slot_q;
  logic          [  RangeSlotBits-1:0]                                 slot_data_q;

  // Hold the slot beside the range tables
  cay_slot_reg #(
      .DataBits(RangeSlotBits)
  ) u_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .load_i   (slot_load_i),
      .ctl_i    (slot_ctl_i),
      .data_i   (slot_data_i),
      .ctl_o    (slot_q),
      .data_o   (slot_data_q)
  );

  // Decode slot at the read point
  assign range_slot = slot_decode(
      req_i.ctl.slot, slot_q, slot_q.table_id inside {TableSrcRange, TableDstRange}
  ).here;
  assign range_write = slot_decode(
      req_i.ctl.slot, slot_q, slot_q.table_id inside {TableSrcRange, TableDstRange}
  ).write;
  assign range_read = slot_decode(
      req_i.ctl.slot, slot_q, slot_q.table_id inside {TableSrcRange, TableDstRange}
  ).read;
  assign slot_field = slot_q.table_id == TableDstRange;
  assign range_index = slot_q.index[RangeIndexWidth-1:0];
  assign range_image = slot_data_q[RangeBits-1:0];

  // Range tables
  for (genvar f = 0; f < FieldCount; f++) begin : gen_field
    logic field_write;

    assign field_write = range_write && (slot_field == 1'(f));

    for (genvar c = 0; c < CopyCount; c++) begin : gen_copy
      logic copy_write;
      logic copy_retire;

      assign copy_write  = field_write && (slot_q.epoch == 1'(c));
      assign copy_retire = retire_i && (epoch_i != 1'(c));

      for (genvar i = 0; i < RangeCount; i++) begin : gen_entry
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            range_q[f][c][i] <= '0;
          end else if (copy_write && (range_index == RangeIndexWidth'(i))) begin
            range_q[f][c][i] <= range_image;
          end else if (copy_retire) begin
            range_q[f][c][i] <= range_q[f][1-c][i];
          end
        end
      end
    end
  end

  // Compare the key's ports, offset 34
  assign port[FieldSrc] = req_i.src_port;
  assign port[FieldDst] = req_i.dst_port;

  for (genvar f = 0; f < FieldCount; f++) begin : gen_compare
    for (genvar i = 0; i < RangeCount; i++) begin : gen_range
      cay_range_t bounds;

      assign bounds = range_q[f][req_i.ctl.epoch][i];
      assign match_d[f][i] = req_i.ctl.valid && (port[f] >= bounds.lo) && (port[f] <= bounds.hi);
    end
  end

  // Register twice to reach offset 36
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q  <= '0;
      vector_q <= '0;
    end else begin
      match_q  <= match_d;
      vector_q <= match_q;
    end
  end

  assign src_range_o = vector_q[FieldSrc];
  assign dst_range_o = vector_q[FieldDst];

  // Read back one range
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= range_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (range_read) begin
      rd_image_q <= range_q[slot_field][slot_q.epoch][range_index];
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_data_o  = rd_valid_q ? RangeReadBits'(rd_image_q) : '0;

  // Slot fields that no table here uses
  logic unused_slot_bits;
  assign unused_slot_bits = ^{slot_q.clear, slot_q.index[CmdIndexWidth-1:RangeIndexWidth]};

  // Static checks
  `CAY_ASSERT_INIT(TwoStages_A, AtAssembly - AtRange == 2)

  // Slots and pipeline words
  `CAY_ASSERT(IndexInRange_A, range_slot |-> (slot_q.index < CmdIndexWidth'(RangeCount)))
  `CAY_ASSERT(NoWriteAtRetire_A, range_write |-> !retire_i)
  `CAY_ASSERT(NotBoth_A, !(req_i.ctl.valid && req_i.ctl.slot))
  `CAY_ASSERT(BubbleNoMatch_A, !$past(req_i.ctl.valid, 2) |-> (vector_q == '0))
  `CAY_ASSERT(ReadDataQuiet_A, !rd_valid_o |-> (rd_data_o == '0))

  `CAY_COVER(SrcMatch_C, req_i.ctl.valid && (match_d[FieldSrc] != '0))
  `CAY_COVER(DstMatch_C, req_i.ctl.valid && (match_d[FieldDst] != '0))
  `CAY_COVER(RangeRead_C, range_read)

endmodule
