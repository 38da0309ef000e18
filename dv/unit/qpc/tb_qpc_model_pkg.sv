// Reference model of the QP commands, events and registers

package tb_qpc_model_pkg;
  import rcz_pkg::*;

  // Register addresses
  localparam int RegId = 'h000;
  localparam int RegCaps = 'h004;
  localparam int RegStatus = 'h008;
  localparam int RegControl = 'h00C;
  localparam int RegLocalMacLo = 'h010;
  localparam int RegLocalMacHi = 'h014;
  localparam int RegLocalIp = 'h018;
  localparam int RegPkey = 'h01C;
  localparam int RegDrrQuantum = 'h020;
  localparam int RegTxStart = 'h024;
  localparam int RegIpFields = 'h028;
  localparam int RegSqDoorbell = 'h040;
  localparam int RegRqDoorbell = 'h044;
  localparam int RegCmdCtrl = 'h080;
  localparam int RegCmdStatus = 'h084;
  localparam int RegCmdQpn = 'h088;
  localparam int RegCmdMask = 'h08C;
  localparam int RegCmdState = 'h090;
  localparam int RegAttrAccess = 'h0A0;
  localparam int RegAttrDmacLo = 'h0A4;
  localparam int RegAttrDmacHi = 'h0A8;
  localparam int RegAttrDip = 'h0AC;
  localparam int RegAttrSport = 'h0B0;
  localparam int RegAttrPmtu = 'h0B4;
  localparam int RegAttrDestQpn = 'h0B8;
  localparam int RegAttrRqPsn = 'h0BC;
  localparam int RegAttrSqPsn = 'h0C0;
  localparam int RegAttrTimers = 'h0C4;
  localparam int RegAttrRdAtomic = 'h0C8;
  localparam int RegQSqBaseLo = 'h0D0;
  localparam int RegQSqBaseHi = 'h0D4;
  localparam int RegQSizes = 'h0D8;
  localparam int RegQRqBaseLo = 'h0DC;
  localparam int RegQRqBaseHi = 'h0E0;
  localparam int RegQScqBaseLo = 'h0E4;
  localparam int RegQScqBaseHi = 'h0E8;
  localparam int RegQRcqBaseLo = 'h0EC;
  localparam int RegQRcqBaseHi = 'h0F0;
  localparam int RegQPd = 'h0F4;
  localparam int RegMrIndex = 'h100;
  localparam int RegMrKey = 'h104;
  localparam int RegMrPd = 'h108;
  localparam int RegMrAccess = 'h10C;
  localparam int RegMrVaLo = 'h110;
  localparam int RegMrVaHi = 'h114;
  localparam int RegMrLength = 'h118;
  localparam int RegMrHostLo = 'h11C;
  localparam int RegMrHostHi = 'h120;
  localparam int RegEvent = 'h140;
  localparam int RegEventCount = 'h144;
  localparam int RegCounterBase = 'h200;

  localparam int StateRst = 0;
  localparam int StateInit = 1;
  localparam int StateRtr = 2;
  localparam int StateRts = 3;
  localparam int StateSqd = 4;
  localparam int StateSqe = 5;
  localparam int StateErr = 6;

  // Mask bit numbers as the register table gives them
  localparam int BitState = 0;
  localparam int BitAccess = 1;
  localparam int BitPath = 2;
  localparam int BitPmtu = 3;
  localparam int BitDestQpn = 4;
  localparam int BitRqPsn = 5;
  localparam int BitSqPsn = 6;
  localparam int BitTimeout = 7;
  localparam int BitRetryCnt = 8;
  localparam int BitRnrRetry = 9;
  localparam int BitMinRnrTimer = 10;
  localparam int BitMaxRdAtomic = 11;
  localparam int BitMaxDestRdAtomic = 12;

  // Result codes and event codes as the specification numbers them
  localparam int StatusOk = 0;
  localparam int StatusBadOp = 1;
  localparam int StatusBadQpn = 2;
  localparam int StatusBadState = 3;
  localparam int StatusBadAttr = 4;
  localparam int StatusNoQpn = 5;
  localparam int StatusBadMr = 6;
  localparam int StatusBusy = 7;

  localparam int EventQpFatal = 1;
  localparam int EventQpReqErr = 2;
  localparam int EventQpAccessErr = 3;
  localparam int EventSqDrained = 4;
  localparam int EventSqDbRefused = 5;
  localparam int EventQpErr = 6;
  localparam int EventDeviceFatal = 7;
  localparam int EventCmdDone = 8;

  localparam int EventDepth = 64;

  // One legal transition: required and optional attribute bits
  typedef struct {
    int from;
    int to;
    int required;
    int optional;
  } transition_t;

  function automatic int bit_of(int index);
    return 1 << index;
  endfunction

  // Legal transitions besides any to RST and any to ERR
  function automatic bit transition_lookup(int from, int to, output int required,
                                           output int optional);
    transition_t table_rows[8];
    table_rows[0] = '{StateRst, StateInit, bit_of(BitAccess), 0};
    table_rows[1] = '{StateInit, StateInit, 0, bit_of(BitAccess)};
    table_rows[2] = '{
        StateInit,
        StateRtr,
        bit_of
        (
            BitPath
        ) |
        bit_of
        (
            BitPmtu
        ) |
        bit_of
        (
            BitDestQpn
        ) |
        bit_of
        (
            BitRqPsn
        ) |
        bit_of
        (
            BitMaxDestRdAtomic
        ) |
        bit_of
        (
            BitMinRnrTimer
        ),
        bit_of(BitAccess)
    };
    table_rows[3] = '{
        StateRtr,
        StateRts,
        bit_of
        (
            BitSqPsn
        ) |
        bit_of
        (
            BitTimeout
        ) |
        bit_of
        (
            BitRetryCnt
        ) |
        bit_of
        (
            BitRnrRetry
        ) |
        bit_of
        (
            BitMaxRdAtomic
        ),
        bit_of(BitAccess) | bit_of(BitMinRnrTimer)
    };
    table_rows[4] = '{StateRts, StateRts, 0, bit_of(BitAccess) | bit_of(BitMinRnrTimer)};
    table_rows[5] = '{StateRts, StateSqd, 0, 0};
    table_rows[6] = '{StateSqd, StateRts, 0, bit_of(BitAccess) | bit_of(BitMinRnrTimer)};
    table_rows[7] = '{
        StateSqd,
        StateSqd,
        0,
        bit_of
        (
            BitAccess
        ) |
        bit_of
        (
            BitPath
        ) |
        bit_of
        (
            BitTimeout
        ) |
        bit_of
        (
            BitRetryCnt
        ) |
        bit_of
        (
            BitRnrRetry
        ) |
        bit_of
        (
            BitMaxRdAtomic
        ) |
        bit_of
        (
            BitMaxDestRdAtomic
        ) |
        bit_of
        (
            BitMinRnrTimer
        )
    };
    required = 0;
    optional = 0;
    if (to == StateRst || to == StateErr) return 1'b1;
    foreach (table_rows[index]) begin
      if (table_rows[index].from == from && table_rows[index].to == to) begin
        required = table_rows[index].required;
        optional = table_rows[index].optional;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Event raised for an error cause, from the async event table
  function automatic int cause_to_event(err_cause_e cause);
    case (cause)
      ERR_CAUSE_HOST_READ, ERR_CAUSE_HOST_WRITE: return EventQpFatal;
      ERR_CAUSE_LOC_INV_REQ: return EventQpReqErr;
      ERR_CAUSE_LOC_ACCESS: return EventQpAccessErr;
      default: return EventQpErr;
    endcase
  endfunction

  // Expected broadcast
  typedef struct {
    qp_cfg_t cfg;
    bit check_state;
    bit check_flush;
  } expected_cfg_t;

  // Outcome of one command
  typedef struct {
    int status;
    int qpn;
    bit flush;
    bit has_event;
    int event_code;
    int state;
    qp_attr_t attr;
    qp_queues_t queues;
    bit has_mr;
    int mr_index;
    mr_entry_t mr;
  } cmd_result_t;

  // The model class shares this package with its constants and types
  /* verilator lint_off DECLFILENAME */
  class qp_model;
    int num_qp;
    int pmtu_max_code;
    bit allocated[];
    bit drained[];
    int state[];
    int gen[];
    qp_attr_t attr[];
    qp_queues_t queues[];
    int free_list[$];
    int stale_count;
    expected_cfg_t expected_cfgs[$];
    int event_fifo[$];
    bit event_overflow;

    function new(int qp_count, int pmtu_code);
      num_qp = qp_count;
      pmtu_max_code = pmtu_code;
      allocated = new[qp_count];
      drained = new[qp_count];
      state = new[qp_count];
      gen = new[qp_count];
      attr = new[qp_count];
      queues = new[qp_count];
      reset();
    endfunction

    // State after reset and the init sweep
    function void reset();
      free_list.delete();
      for (int qpn = 0; qpn < num_qp; qpn++) begin
        allocated[qpn] = 1'b0;
        drained[qpn] = 1'b0;
        state[qpn] = StateRst;
        gen[qpn] = 0;
        attr[qpn] = '0;
        queues[qpn] = '0;
        if (qpn >= 2) free_list.push_back(qpn);
      end
      stale_count = 0;
      expected_cfgs.delete();
      event_fifo.delete();
      event_overflow = 1'b0;
    endfunction

    // Encode an event as the EVENT register shows it
    function void push_event(int code, int qpn);
      if (event_fifo.size() >= EventDepth) begin
        event_overflow = 1'b1;
      end else begin
        event_fifo.push_back((1 << 31) | (code << 16) | qpn);
      end
    endfunction

    // Read and clear the overflow flag, as a read of EVENT_COUNT does
    function bit take_overflow();
      bit value;
      value = event_overflow;
      event_overflow = 1'b0;
      return value;
    endfunction

    function void expect_cfg(cfg_kind_e kind, int qpn, bit check_state, bit check_flush);
      expected_cfg_t item;
      item.cfg = '0;
      item.cfg.kind = kind;
      item.cfg.qpn = qpn_t'(qpn);
      item.cfg.gen = gen_t'(gen[qpn]);
      item.cfg.state = qp_state_e'(state[qpn]);
      item.cfg.attr = attr[qpn];
      item.cfg.queues = queues[qpn];
      item.cfg.by_command = 1'b1;
      item.check_state = check_state;
      item.check_flush = check_flush;
      expected_cfgs.push_back(item);
    endfunction

    function bit qpn_valid(int qpn);
      return qpn >= 2 && qpn < num_qp && allocated[qpn];
    endfunction

    // Modify check and effect
    function int modify(int qpn, int target_field, int mask, qp_attr_t request, output bit flush);
      int target;
      int required;
      int optional;
      int attr_bits;
      bit value_bad;
      flush = 1'b0;
      if (!qpn_valid(qpn)) return StatusBadQpn;
      target = mask[BitState] ? target_field : state[qpn];
      if (!transition_lookup(state[qpn], target, required, optional)) return StatusBadState;
      attr_bits = mask & ~bit_of(BitState);
      if ((required & ~attr_bits) != 0 || (attr_bits & ~(required | optional)) != 0) begin
        return StatusBadAttr;
      end
      value_bad = 1'b0;
      if (mask[BitPmtu] && (int'(request.pmtu) < 1 || int'(request.pmtu) > 5 ||
                             int'(request.pmtu) > pmtu_max_code))
        value_bad = 1'b1;
      if (mask[BitMaxRdAtomic] && request.max_rd_atomic > 16) value_bad = 1'b1;
      if (mask[BitMaxDestRdAtomic] && request.max_dest_rd_atomic > 16) value_bad = 1'b1;
      if (value_bad) return StatusBadAttr;
      if (state[qpn] == StateSqd && target == StateSqd && attr_bits != 0 && !drained[qpn]) begin
        return StatusBusy;
      end

      // Into RST or ERR
      if (target == StateRst) begin
        state[qpn] = StateRst;
        gen[qpn] = (gen[qpn] + 1) % 256;
        drained[qpn] = 1'b0;
        expect_cfg(CFG_ROW_RESET, qpn, 1'b1, 1'b1);
        flush = 1'b1;
        return StatusOk;
      end
      if (target == StateErr) begin
        state[qpn]   = StateErr;
        drained[qpn] = 1'b0;
        expect_cfg(CFG_STATE, qpn, 1'b1, 1'b1);
        flush = 1'b1;
        return StatusOk;
      end

      // Attributes first, then the state
      if (mask[BitAccess]) attr[qpn].access = request.access;
      if (mask[BitPath]) begin
        attr[qpn].dest_mac  = request.dest_mac;
        attr[qpn].dest_ip   = request.dest_ip;
        attr[qpn].udp_sport = request.udp_sport;
      end
      if (mask[BitPmtu]) attr[qpn].pmtu = request.pmtu;
      if (mask[BitDestQpn]) attr[qpn].dest_qpn = request.dest_qpn;
      if (mask[BitRqPsn]) attr[qpn].rq_psn = request.rq_psn;
      if (mask[BitSqPsn]) attr[qpn].sq_psn = request.sq_psn;
      if (mask[BitTimeout]) attr[qpn].timeout = request.timeout;
      if (mask[BitRetryCnt]) attr[qpn].retry_cnt = request.retry_cnt;
      if (mask[BitRnrRetry]) attr[qpn].rnr_retry = request.rnr_retry;
      if (mask[BitMinRnrTimer]) attr[qpn].min_rnr_timer = request.min_rnr_timer;
      if (mask[BitMaxRdAtomic]) attr[qpn].max_rd_atomic = request.max_rd_atomic;
      if (mask[BitMaxDestRdAtomic]) attr[qpn].max_dest_rd_atomic = request.max_dest_rd_atomic;
      if (attr_bits != 0) expect_cfg(CFG_ATTR, qpn, 1'b0, 1'b0);
      if (target != state[qpn]) begin
        if (target == StateSqd) drained[qpn] = 1'b0;
        state[qpn] = target;
        expect_cfg(CFG_STATE, qpn, 1'b1, 1'b0);
      end
      if (target != StateSqd) drained[qpn] = 1'b0;
      return StatusOk;
    endfunction

    // One command from its input registers
    function cmd_result_t command(int op, int qpn, int target_field, int mask, qp_attr_t request,
                                  qp_queues_t request_queues, int mr_index, mr_entry_t request_mr);
      cmd_result_t result;
      logic [64:0] va_end;
      logic [64:0] host_end;
      result.flush = 1'b0;
      result.has_event = 1'b0;
      result.event_code = 0;
      result.state = 0;
      result.has_mr = 1'b0;
      result.mr_index = 0;
      result.attr = '0;
      result.queues = '0;
      result.mr = '0;
      result.qpn = qpn;
      result.status = StatusOk;
      case (op)
        0: result.status = StatusOk;
        1: begin
          if (request_queues.sq_base % 128 != 0 || request_queues.rq_base % 16 != 0 ||
              request_queues.scq_base % 32 != 0 || request_queues.rcq_base % 32 != 0) begin
            result.status = StatusBadAttr;
          end else if (free_list.size() == 0) begin
            result.status = StatusNoQpn;
          end else begin
            result.qpn = free_list.pop_front();
            allocated[result.qpn] = 1'b1;
            drained[result.qpn] = 1'b0;
            state[result.qpn] = StateRst;
            gen[result.qpn] = (gen[result.qpn] + 1) % 256;
            attr[result.qpn] = '0;
            queues[result.qpn] = request_queues;
            expect_cfg(CFG_ROW_RESET, result.qpn, 1'b1, 1'b0);
          end
        end
        2: begin
          result.status = modify(qpn, target_field, mask, request, result.flush);
          if (result.flush) begin
            result.has_event  = 1'b1;
            result.event_code = EventCmdDone;
          end
        end
        3: begin
          if (!qpn_valid(qpn)) begin
            result.status = StatusBadQpn;
          end else begin
            result.state  = state[qpn];
            result.attr   = attr[qpn];
            result.queues = queues[qpn];
          end
        end
        4: begin
          if (!qpn_valid(qpn)) begin
            result.status = StatusBadQpn;
          end else if (state[qpn] != StateRst) begin
            result.status = StatusBadState;
          end else begin
            allocated[qpn] = 1'b0;
            free_list.push_back(qpn);
          end
        end
        5: begin
          va_end   = {1'b0, request_mr.va} + 65'(request_mr.length);
          host_end = {1'b0, request_mr.host_base} + 65'(request_mr.length);
          if (va_end > {1'b1, 64'd0} || host_end > {1'b1, 64'd0}) begin
            result.status = StatusBadMr;
          end else begin
            result.has_mr = 1'b1;
            result.mr_index = mr_index;
            result.mr = request_mr;
            result.mr.valid = 1'b1;
          end
        end
        6: begin
          result.has_mr = 1'b1;
          result.mr_index = mr_index;
          result.mr = '0;
        end
        default: result.status = StatusBadOp;
      endcase
      if (result.has_event) push_event(result.event_code, qpn);
      return result;
    endfunction

    // Error event from a datapath unit
    function void error_event(int qpn, int event_gen, err_cause_e cause);
      if (qpn >= num_qp || !allocated[qpn] || gen[qpn] != event_gen) begin
        stale_count++;
        return;
      end
      if (state[qpn] == StateErr || state[qpn] == StateRst) return;
      state[qpn]   = StateErr;
      drained[qpn] = 1'b0;
      expect_cfg(CFG_STATE, qpn, 1'b1, 1'b1);
      expected_cfgs[$].cfg.by_command = 1'b0;
      push_event(cause_to_event(cause), qpn);
    endfunction

    // SQ drained notice from the tracker
    function void drained_notice(int qpn, int event_gen);
      if (qpn >= num_qp || !allocated[qpn] || gen[qpn] != event_gen) begin
        stale_count++;
        return;
      end
      if (state[qpn] == StateSqd && !drained[qpn]) begin
        drained[qpn] = 1'b1;
        push_event(EventSqDrained, qpn);
      end
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
