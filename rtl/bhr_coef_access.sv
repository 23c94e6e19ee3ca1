// Bank window access

`include "bhr_assert.svh"

module bhr_coef_access
  import bhr_pkg::*;
#(
    localparam int unsigned AddrW = PAT_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                           req_valid_i,
    input  bhr_bank_req_t                  req_i,
    output logic                           req_done_o,
    output logic                           req_err_o,
    output logic          [APB_DATA_W-1:0] rdata_o,

    input logic hold_i,

    input logic [NPAT-1:0] select_i,
    input logic [NPAT-1:0] dirty_i,
    input logic [NPAT-1:0] firmware_i,
    input logic            inflight_i,

    output logic                       read_o,
    output logic           [AddrW-1:0] read_addr_o,
    input  bhr_rls_state_t             read_state_i,

    output logic             take_o,
    output logic [PAT_W-1:0] take_pattern_o,
    output logic             took_o,

    output logic                       write_o,
    output logic           [AddrW-1:0] write_addr_o,
    output bhr_rls_state_t             write_state_o,
    input  logic                       converted_i,

    output logic idle_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned StrobeW = APB_DATA_W / ByteW;

  typedef enum logic [2:0] {
    AccIdle,
    AccRead,
    AccModify,
    AccWrite,
    AccConvert,
    AccRespond,
    AccRelease
  } access_state_e;

  access_state_e state_q, state_d;
  bhr_bank_req_t req_q;
  logic err_q, err_d;
  logic shadow_q;
  logic [APB_DATA_W-1:0] rdata_q;
  bhr_rls_state_t entry_q;

  logic request_err;
  logic entry_select;
  logic entry_dirty;
  logic entry_firmware;
  logic source_copy;
  logic [APB_DATA_W-1:0] image;
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [APB_DATA_W-1:0] merged;

  // Extend a field to a word, the signed ones with their sign
  function automatic logic [APB_DATA_W-1:0] field_image(input bhr_rls_state_t entry,
                                                        input logic [FIELD_W-1:0] field);
    unique case (field)
      FLD_T1:  return APB_DATA_W'(entry.t1);
      FLD_T2:  return APB_DATA_W'(entry.t2);
      FLD_M0:  return APB_DATA_W'(entry.m0);
      FLD_M1:  return APB_DATA_W'(entry.m1);
      FLD_M2:  return APB_DATA_W'(entry.m2);
      FLD_VAR: return APB_DATA_W'(entry.s2);
      FLD_P11: return entry.p11;
      FLD_P12: return entry.p12;
      FLD_P22: return entry.p22;
      default: return '0;
    endcase
  endfunction

  // Replace a field by the low bits of a word
  function automatic bhr_rls_state_t field_replace(input bhr_rls_state_t entry,
                                                   input logic [FIELD_W-1:0] field,
                                                   input logic [APB_DATA_W-1:0] value);
    bhr_rls_state_t updated;
    updated = entry;
    unique case (field)
      FLD_T1:  updated.t1 = value[RLS_TAP_W-1:0];
      FLD_T2:  updated.t2 = value[RLS_TAP_W-1:0];
      FLD_M0:  updated.m0 = value[RLS_MEAN_W-1:0];
      FLD_M1:  updated.m1 = value[RLS_MEAN_W-1:0];
      FLD_M2:  updated.m2 = value[RLS_MEAN_W-1:0];
      FLD_VAR: updated.s2 = value[VAR_W-1:0];
      FLD_P11: updated.p11 = value;
      FLD_P12: updated.p12 = value;
      FLD_P22: updated.p22 = value;
      default: ;
    endcase
    return updated;
  endfunction

  // Decode the request
  assign request_err = req_i.field > FLD_P22 || (req_i.write && req_i.active);

  // Pick the copy to read
  // A write starts from the shadow copy only when firmware already owns the pending change.
  always_comb begin
    entry_select = select_i[req_q.pattern];
    entry_dirty = dirty_i[req_q.pattern];
    entry_firmware = firmware_i[req_q.pattern];
    if (req_q.write) begin
      source_copy = entry_dirty && entry_firmware ? !entry_select : entry_select;
    end else if (req_q.active) begin
      source_copy = entry_select;
    end else begin
      source_copy = entry_dirty ? !entry_select : entry_select;
    end
  end

  // Read once nothing is in flight, so that every update issued before the access is in the bank
  assign read_o = state_q == AccRead && !inflight_i;
  assign read_addr_o = {source_copy, req_q.pattern};

  // Take the entry for firmware in the read cycle
  assign take_o = read_o && req_q.write;
  assign take_pattern_o = req_q.pattern;
  assign took_o = take_o && entry_dirty && !entry_firmware;

  // Merge the strobed bytes into the field image
  always_comb begin
    image = field_image(read_state_i, req_q.field);
    for (int unsigned byte_index = 0; byte_index < StrobeW; byte_index++) begin
      strobe_mask[byte_index*ByteW+:ByteW] = {ByteW{req_q.wstrb[byte_index]}};
    end
    merged = (image & ~strobe_mask) | (req_q.wdata & strobe_mask);
  end

  // Step through one access
  always_comb begin
    state_d = state_q;
    err_d   = err_q;
    unique case (state_q)
      AccIdle: begin
        if (req_valid_i && !hold_i) begin
          err_d   = request_err;
          state_d = request_err ? AccRespond : AccRead;
        end
      end
      AccRead: begin
        if (read_o) begin
          state_d = AccModify;
        end
      end
      AccModify: state_d = req_q.write ? AccWrite : AccRespond;
      AccWrite: state_d = AccConvert;
      AccConvert: begin
        if (converted_i) begin
          state_d = AccRespond;
        end
      end
      AccRespond: state_d = AccRelease;
      AccRelease: state_d = AccIdle;
      default: state_d = AccIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AccIdle;
      err_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      err_q   <= err_d;
    end
  end

  // Hold the request, the shadow copy, the read data and the new entry
  always_ff @(posedge clk_i) begin
    if (state_q == AccIdle) begin
      req_q   <= req_i;
      rdata_q <= '0;
    end
    if (take_o) begin
      shadow_q <= !entry_select;
    end
    if (state_q == AccModify) begin
      if (req_q.write) begin
        entry_q <= field_replace(read_state_i, req_q.field, merged);
      end else begin
        rdata_q <= image;
      end
    end
  end

  assign req_done_o = state_q == AccRespond;
  assign req_err_o = req_done_o && err_q;
  assign rdata_o = rdata_q;

  assign write_o = state_q == AccWrite;
  assign write_addr_o = {shadow_q, req_q.pattern};
  assign write_state_o = entry_q;

  assign idle_o = state_q == AccIdle || state_q == AccRelease;

  // Check the request handshake
  `BHR_ASSERT_KNOWN(RequestValidKnown_A, req_valid_i)
  `BHR_ASSERT(DoneWithRequest_A, req_done_o |-> req_valid_i)
  `BHR_ASSERT(RequestHeld_A, !idle_o |-> req_valid_i)
  `BHR_ASSERT(RequestStable_A, !idle_o |-> $stable(req_i))
  `BHR_ASSERT(NoAccessDuringPass_A, !idle_o |-> !hold_i)
  `BHR_ASSERT(ReadDataZeroOnError_A, req_err_o |-> rdata_o == '0)
  `BHR_ASSERT(ConvertOnlyForWrite_A, converted_i |-> state_q == AccConvert)

endmodule
