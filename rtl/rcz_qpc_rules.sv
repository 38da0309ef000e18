// Modify transition and attribute rules

module rcz_qpc_rules
  import rcz_pkg::*;
#(
    parameter int PMTU_MAX = PMTU_MAX_DEFAULT
) (
    input  qp_state_e                     current_state,
    input  logic                          drained,
    input  logic        [ATTR_MASK_W-1:0] mask,
    input  logic        [            2:0] target_field,
    input  pmtu_e                         pmtu,
    input  logic        [            4:0] max_rd_atomic,
    input  logic        [            4:0] max_dest_rd_atomic,
    output qp_state_e                     rules_target,
    output cmd_status_e                   rules_status
);

  localparam logic [2:0] PmtuMaxCode = 3'($clog2(PMTU_MAX) - 7);

  // Attribute bits by name
  localparam logic [ATTR_MASK_W-1:0] BitAccess = ATTR_MASK_W'(1) << MASK_ACCESS;
  localparam logic [ATTR_MASK_W-1:0] BitPath = ATTR_MASK_W'(1) << MASK_PATH;
  localparam logic [ATTR_MASK_W-1:0] BitPmtu = ATTR_MASK_W'(1) << MASK_PMTU;
  localparam logic [ATTR_MASK_W-1:0] BitDestQpn = ATTR_MASK_W'(1) << MASK_DEST_QPN;
  localparam logic [ATTR_MASK_W-1:0] BitRqPsn = ATTR_MASK_W'(1) << MASK_RQ_PSN;
  localparam logic [ATTR_MASK_W-1:0] BitSqPsn = ATTR_MASK_W'(1) << MASK_SQ_PSN;
  localparam logic [ATTR_MASK_W-1:0] BitTimeout = ATTR_MASK_W'(1) << MASK_TIMEOUT;
  localparam logic [ATTR_MASK_W-1:0] BitRetryCnt = ATTR_MASK_W'(1) << MASK_RETRY_CNT;
  localparam logic [ATTR_MASK_W-1:0] BitRnrRetry = ATTR_MASK_W'(1) << MASK_RNR_RETRY;
  localparam logic [ATTR_MASK_W-1:0] BitMinRnrTimer = ATTR_MASK_W'(1) << MASK_MIN_RNR_TIMER;
  localparam logic [ATTR_MASK_W-1:0] BitMaxRdAtomic = ATTR_MASK_W'(1) << MASK_MAX_RD_ATOMIC;
  localparam logic [ATTR_MASK_W-1:0] BitMaxDestRdAtomic =
      ATTR_MASK_W'(1) << MASK_MAX_DEST_RD_ATOMIC;
  localparam logic [ATTR_MASK_W-1:0] BitState = ATTR_MASK_W'(1) << MASK_STATE;

  logic                   legal;
  logic [ATTR_MASK_W-1:0] required;
  logic [ATTR_MASK_W-1:0] optional;
  logic [ATTR_MASK_W-1:0] attr_bits;
  logic                   mask_bad;
  logic                   value_bad;
  logic                   busy;

  assign rules_target = mask[MASK_STATE] ? qp_state_e'(target_field) : current_state;
  assign attr_bits = mask & ~BitState;

  // Look up the transition
  always_comb begin
    legal = 1'b0;
    required = '0;
    optional = '0;
    if (rules_target == QPS_RST || rules_target == QPS_ERR) begin
      legal = 1'b1;
    end else begin
      case ({
        current_state, rules_target
      })
        {
          QPS_RST, QPS_INIT
        } : begin
          legal = 1'b1;
          required = BitAccess;
        end
        {
          QPS_INIT, QPS_INIT
        } : begin
          legal = 1'b1;
          optional = BitAccess;
        end
        {
          QPS_INIT, QPS_RTR
        } : begin
          legal = 1'b1;
          required = BitPath | BitPmtu | BitDestQpn | BitRqPsn | BitMaxDestRdAtomic |
              BitMinRnrTimer;
          optional = BitAccess;
        end
        {
          QPS_RTR, QPS_RTS
        } : begin
          legal = 1'b1;
          required = BitSqPsn | BitTimeout | BitRetryCnt | BitRnrRetry | BitMaxRdAtomic;
          optional = BitAccess | BitMinRnrTimer;
        end
        {
          QPS_RTS, QPS_RTS
        }, {
          QPS_SQD, QPS_RTS
        } : begin
          legal = 1'b1;
          optional = BitAccess | BitMinRnrTimer;
        end
        {
          QPS_RTS, QPS_SQD
        } : begin
          legal = 1'b1;
        end
        {
          QPS_SQD, QPS_SQD
        } : begin
          legal = 1'b1;
          optional = BitAccess | BitPath | BitTimeout | BitRetryCnt | BitRnrRetry |
              BitMaxRdAtomic | BitMaxDestRdAtomic | BitMinRnrTimer;
        end
        default: ;
      endcase
    end
  end

  // Check the mask and the named values
  assign mask_bad = (required & ~attr_bits) != '0 || (attr_bits & ~(required | optional)) != '0;
  assign value_bad = (mask[MASK_PMTU] && (pmtu < PMTU_256 || pmtu > PMTU_4096 ||
      pmtu > PmtuMaxCode)) || (mask[MASK_MAX_RD_ATOMIC] && max_rd_atomic > 5'd16) ||
      (mask[MASK_MAX_DEST_RD_ATOMIC] && max_dest_rd_atomic > 5'd16);
  assign busy = current_state == QPS_SQD && rules_target == QPS_SQD && attr_bits != '0 && !drained;

  always_comb begin
    if (!legal) begin
      rules_status = CMD_ERR_BAD_STATE;
    end else if (mask_bad || value_bad) begin
      rules_status = CMD_ERR_BAD_ATTR;
    end else if (busy) begin
      rules_status = CMD_ERR_BUSY;
    end else begin
      rules_status = CMD_OK;
    end
  end

endmodule
