package ingress_model_pkg;

  import enf_pkg::*;

  import "DPI-C" function int unsigned tb_ingress_crc32(
    input int unsigned crc,
    input int unsigned word
  );

  typedef struct {
    bit         rst_n;
    bit         tp_valid;
    bit [31:0]  tp_data;
    bit         tap_valid;
    bit         tap_last;
    bit [31:0]  tap_data;
    bit         tap_abort;
    bit         axis_valid;
    bit         axis_last;
    bit [31:0]  axis_data;
    bit         axis_credit;
    bit [15:0]  release_time;
    bit [15:0]  stall_limit;
    bit         lock_valid;
    enf_owner_e lock_owner;
    bit         clear;
    bit [31:0]  fuse_status;
    bit [31:0]  sched_status;
  } model_inputs_t;

  // one word position between the ports and the check stage
  typedef struct {
    bit            valid;
    enf_kind_e     kind;
    enf_source_e   source;
    bit            closed;
    enf_err_code_e code;
    bit [31:0]     data;
  } model_slot_t;

  typedef enum int {
    EXPECT_HEADER,
    IN_PACKET,
    RESYNC
  } model_frame_e;

  class ingress_model;

    int unsigned                node_count;
    bit                         enable_axis;

    // arbitration and framing
    enf_owner_e                 owner;
    enf_owner_e                 winner;
    bit                         tap_ready;
    bit                         axis_ready;
    model_frame_e               frame;
    int unsigned                left;
    bit                         packet_return;
    enf_source_e                packet_source;
    int unsigned                stall_idle;
    int unsigned                release_idle;
    int                         credits;
    bit                         close_wait;
    model_slot_t                slot;
    bit                         drop_valid;
    bit                  [31:0] drop_data;

    // check stage
    bit                  [31:0] crc_run;
    bit                  [31:0] check_header;
    bit                         status_frame;
    bit                         command_frame;
    int unsigned                word_index;
    bit                         page_zero;
    bit                  [ 3:0] command;
    bit                         command_reserved;

    // visible state
    enf_ring_word_t             ring;
    enf_ctrl_cmd_t              fuse_command;
    enf_ingress_errors_t        errors;

    // what the run exercised
    int unsigned                code_count        [16];
    int unsigned                grant_count       [ 4];
    int unsigned                credit_wait_count;
    int unsigned                close_wait_count;
    int unsigned                fill_count;
    int unsigned                command_count;
    int unsigned                clear_count;
    int unsigned                saturated_count;

    function new(int unsigned node_count, bit enable_axis);
      this.node_count  = node_count;
      this.enable_axis = enable_axis;
      reset();
    endfunction

    function void reset();
      owner         = OWNER_NONE;
      winner        = OWNER_NONE;
      tap_ready     = 0;
      axis_ready    = 0;
      frame         = EXPECT_HEADER;
      left          = 0;
      packet_return = 0;
      packet_source = SRC_TEST_PORT;
      stall_idle    = 0;
      release_idle  = 0;
      credits       = 96;
      close_wait    = 0;
      slot          = empty_slot();
      drop_valid    = 0;
      drop_data     = 0;
      crc_run       = 0;
      check_header  = 0;
      status_frame  = 0;
      command_frame = 0;
      word_index    = 0;
      page_zero     = 0;
      command       = 0;
      ring          = '0;
      fuse_command  = '0;
      errors        = '0;
    endfunction

    static function model_slot_t empty_slot();
      return
      '{valid: 0, kind: KIND_NONE, source: SRC_TEST_PORT, closed: 0, code: ERR_NONE, data: 0}
      ;
    endfunction

    static function enf_source_e source_of(enf_owner_e owner);
      case (owner)
        OWNER_TAP:  return SRC_TAP;
        OWNER_AXIS: return SRC_AXIS;
        default:    return SRC_TEST_PORT;
      endcase
    endfunction

    // header rules of the packet format
    function enf_err_code_e header_error(bit [31:0] word);
      bit [3:0] opcode = word[31:28];
      bit [1:0] mode = word[27:26];
      bit [5:0] field = word[25:20];
      bit       ret = word[19];
      bit [2:0] reserved = word[18:16];
      int       length = int'(word[15:0]);
      bit       dest_ok;
      bit       length_ok;

      if (opcode == 0 || opcode > 7) return ERR_OPCODE;

      if (opcode == 7) dest_ok = mode == 3;
      else if (opcode == 4) dest_ok = 1;
      else dest_ok = mode != 3;
      if (mode == 0) dest_ok &= int'(field) < node_count;
      else if (mode == 1) dest_ok &= field < 16;
      else dest_ok &= field == 0;
      if (!dest_ok) return ERR_DEST;

      if (reserved != 0) return ERR_RESERVED;

      case (opcode)
        1: length_ok = length == 3;
        2: length_ok = length >= 2;
        3: length_ok = length == 0;
        4: length_ok = (mode == 1 || mode == 2) ? length == node_count + 1 : length == 17;
        5: length_ok = length == 10;
        default: length_ok = length == 1;
      endcase
      if (!length_ok) return ERR_LENGTH;

      if (opcode == 4 && !ret) return ERR_STATUS_NORET;
      return ERR_NONE;
    endfunction

    function bit allowed(model_inputs_t in, enf_owner_e port);
      return !in.lock_valid || in.lock_owner == port;
    endfunction

    // ready and the port that may transfer this cycle
    function void comb(model_inputs_t in);
      bit needs_credit;
      winner = owner;
      if (owner == OWNER_NONE) begin
        if (in.tp_valid && allowed(in, OWNER_TEST_PORT)) winner = OWNER_TEST_PORT;
        else if (in.tap_valid && !in.tap_abort && allowed(in, OWNER_TAP)) winner = OWNER_TAP;
        else if (enable_axis && in.axis_valid && allowed(in, OWNER_AXIS)) winner = OWNER_AXIS;
      end
      tap_ready = in.rst_n && winner == OWNER_TAP && !in.tap_abort;
      if (frame == EXPECT_HEADER) needs_credit = in.axis_data[19];
      else needs_credit = frame == IN_PACKET && packet_return;
      axis_ready = in.rst_n && enable_axis && winner == OWNER_AXIS && !close_wait &&
          (!needs_credit || credits > 0);
    endfunction

    function bit [15:0] bump(bit [15:0] count);
      if (count == 16'hFFFF) begin
        saturated_count++;
        return count;
      end
      return count + 1;
    endfunction

    function bit [31:0] page_word(int unsigned index, model_inputs_t in);
      case (index)
        1: return {errors.crc_errors, errors.header_errors};
        2: return {errors.ownership_errors, errors.truncations};
        3: return {16'h0, errors.framing_errors};
        4: return {23'h0, in.lock_owner, in.lock_valid, owner, errors.last_code};
        5: return errors.last_header;
        6: return in.fuse_status;
        7: return in.sched_status;
        8: return {23'h0, enable_axis, 8'(node_count)};
        default: return 0;
      endcase
    endfunction

    // check register, crc, controller frames, counters
    function void check_stage(model_inputs_t in);
      enf_err_code_e code = ERR_NONE;
      bit [31:0] word = 0;
      bit clear = in.clear;
      bit crc_good;
      enf_err_code_e best;

      ring = '0;
      fuse_command = '0;
      if (slot.valid) begin
        ring.valid  = 1;
        ring.kind   = slot.kind;
        ring.source = slot.source;
        ring.data   = slot.data;
        case (slot.kind)
          KIND_HEADER: begin
            crc_run = tb_ingress_crc32(0, slot.data);
            check_header = slot.data;
            status_frame = slot.data[31:28] == 4 && slot.data[27:26] == 3;
            command_frame = slot.data[31:28] == 7;
            word_index = 0;
          end
          KIND_PAYLOAD: begin
            if (status_frame && word_index > 0) begin
              ring.data = page_zero ? page_word(word_index, in) : 0;
              fill_count++;
            end
            if (word_index == 0) begin
              page_zero = slot.data[3:0] == 0;
              command   = slot.data[3:0];
              command_reserved = slot.data[31:4] != 0;
            end
            word_index++;
            crc_run = tb_ingress_crc32(crc_run, slot.data);
          end
          default: begin
            crc_good = slot.data == crc_run;
            ring.trailer_ok = !slot.closed && crc_good;
            if (slot.closed) code = slot.code;
            else if (!crc_good) code = ERR_CRC;
            else code = slot.code;
            word = check_header;
            if (command_frame && ring.trailer_ok) begin
              if (command_reserved || command > 5) begin
                fuse_command = '{valid: 1'b1, undefined: 1'b1, command: enf_ctrl_cmd_e'(command)};
                command_count++;
              end else if (command inside {[1 : 4]}) begin
                fuse_command = '{valid: 1'b1, undefined: 1'b0, command: enf_ctrl_cmd_e'(command)};
                command_count++;
              end else if (command == 5) begin
                clear = 1;
                clear_count++;
              end
            end
            status_frame  = 0;
            command_frame = 0;
          end
        endcase
      end else if (slot.code != ERR_NONE) begin
        code = slot.code;
        word = slot.data;
      end

      if (clear) errors = '0;
      if (code != ERR_NONE) code_count[code]++;
      if (drop_valid) code_count[ERR_OWNERSHIP]++;
      case (code)
        ERR_OPCODE, ERR_DEST, ERR_RESERVED, ERR_LENGTH, ERR_STATUS_NORET:
        errors.header_errors = bump(errors.header_errors);
        ERR_CRC: errors.crc_errors = bump(errors.crc_errors);
        ERR_STALL, ERR_EARLY_LAST, ERR_TAP_ABORT: errors.truncations = bump(errors.truncations);
        ERR_NO_LAST: errors.framing_errors = bump(errors.framing_errors);
        default: ;
      endcase
      if (drop_valid) errors.ownership_errors = bump(errors.ownership_errors);

      best = code;
      if (drop_valid && (code == ERR_NONE || code > ERR_OWNERSHIP)) begin
        best = ERR_OWNERSHIP;
        word = drop_data;
      end
      if (best != ERR_NONE) begin
        errors.last_code   = best;
        errors.last_header = word;
      end
    endfunction

    function model_slot_t closing(enf_err_code_e code);
      return
      '{valid: 1, kind: KIND_TRAILER, source: packet_source, closed: 1, code: code, data: 0}
      ;
    endfunction

    // ports, ownership and framing
    function void port_stage(model_inputs_t in);
      model_slot_t          next = empty_slot();
      bit                   took = 0;
      bit            [31:0] word = 0;
      bit                   last = 0;
      enf_source_e          word_source;
      bit                   marked_end;
      bit                   offered;
      bit                   idle;
      bit                   busy;
      bit                   aborting;
      bit                   spend = 0;
      bit                   stall_hit = 0;
      bit                   release_hit = 0;
      enf_err_code_e        error;

      comb(in);
      word_source = source_of(winner);
      case (winner)
        OWNER_TEST_PORT: begin
          took = in.tp_valid;
          word = in.tp_data;
        end
        OWNER_TAP: begin
          took = in.tap_valid && tap_ready;
          word = in.tap_data;
          last = in.tap_last;
        end
        OWNER_AXIS: begin
          took = in.axis_valid && axis_ready;
          word = in.axis_data;
          last = in.axis_last;
        end
        default: ;
      endcase
      marked_end = word_source != SRC_TEST_PORT && last;
      drop_valid = in.tp_valid && winner != OWNER_TEST_PORT;
      drop_data  = in.tp_data;
      if (owner == OWNER_NONE && winner != OWNER_NONE) grant_count[winner]++;
      if (winner == OWNER_AXIS && in.axis_valid && !axis_ready) credit_wait_count++;

      case (owner)
        OWNER_TEST_PORT: offered = in.tp_valid;
        OWNER_TAP: offered = in.tap_valid;
        OWNER_AXIS: offered = in.axis_valid;
        default: offered = 1;
      endcase
      idle = !offered;
      busy = frame != EXPECT_HEADER;
      aborting = owner == OWNER_TAP && in.tap_abort;

      // source-idle cycles, inside and outside a packet
      if (busy && idle) begin
        stall_idle++;
        if (in.stall_limit != 0 && stall_idle >= in.stall_limit) begin
          stall_hit  = 1;
          stall_idle = 0;
        end
      end else begin
        stall_idle = 0;
      end
      if (!busy && idle) begin
        release_idle++;
        if (release_idle >= in.release_time) begin
          release_hit  = 1;
          release_idle = 0;
        end
      end else begin
        release_idle = 0;
      end

      case (frame)
        EXPECT_HEADER: begin
          if (took) begin
            error = header_error(word);
            packet_source = word_source;
            if (error != ERR_NONE) begin
              next.code = error;
              next.data = word;
              if (!marked_end) frame = RESYNC;
            end else if (word_source == SRC_AXIS && last) begin
              next.code = ERR_EARLY_LAST;
              next.data = word;
            end else begin
              next = '{
                  valid: 1,
                  kind: KIND_HEADER,
                  source: word_source,
                  closed: 0,
                  code: ERR_NONE,
                  data: word
              };
              frame = IN_PACKET;
              left = int'(word[15:0]);
              packet_return = word[19];
              spend = word_source == SRC_AXIS && packet_return;
            end
          end
        end
        IN_PACKET: begin
          if (aborting) begin
            next  = closing(ERR_TAP_ABORT);
            frame = EXPECT_HEADER;
          end else if (took) begin
            next = '{
                valid: 1,
                kind: KIND_PAYLOAD,
                source: packet_source,
                closed: 0,
                code: ERR_NONE,
                data: word
            };
            spend = packet_source == SRC_AXIS && packet_return;
            if (left == 0) begin
              next.kind = KIND_TRAILER;
              frame = EXPECT_HEADER;
              if (packet_source == SRC_AXIS && !last) begin
                next.code = ERR_NO_LAST;
                frame = RESYNC;
              end
            end else if (packet_source == SRC_AXIS && last) begin
              next  = closing(ERR_EARLY_LAST);
              frame = EXPECT_HEADER;
            end else begin
              left--;
            end
          end else if (stall_hit || close_wait) begin
            if (packet_source == SRC_AXIS && packet_return && credits == 0) begin
              close_wait = 1;
              close_wait_count++;
            end else begin
              next = closing(ERR_STALL);
              spend = packet_source == SRC_AXIS && packet_return;
              close_wait = 0;
              frame = packet_source == SRC_TEST_PORT ? EXPECT_HEADER : RESYNC;
            end
          end
        end
        default: begin
          if (aborting) frame = EXPECT_HEADER;
          else if (took) begin
            if (marked_end) frame = EXPECT_HEADER;
          end else if (idle && (packet_source == SRC_TEST_PORT || stall_hit)) begin
            frame = EXPECT_HEADER;
          end
        end
      endcase

      if (owner == OWNER_NONE) owner = winner;
      else if (aborting || release_hit) owner = OWNER_NONE;

      if (enable_axis) begin
        credits = credits - int'(spend) + int'(in.axis_credit);
        if (credits > 96) credits = 96;
      end
      slot = next;
    endfunction

    function void clock(model_inputs_t in);
      if (!in.rst_n) begin
        reset();
        return;
      end
      check_stage(in);
      port_stage(in);
    endfunction

  endclass

endpackage
