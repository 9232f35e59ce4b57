package enf_ingress_pkg;

  import enf_pkg::*;

  localparam int unsigned CreditWidth = 7;
  localparam logic [CreditWidth-1:0] CreditCount = 7'd96;
  localparam int unsigned StatusIndexWidth = 5;

  typedef enum logic [1:0] {
    FRAME_IDLE    = 2'd0,
    FRAME_BODY    = 2'd1,
    FRAME_DISCARD = 2'd2
  } enf_ingress_frame_e;

  // port register, one word position ahead of the check register
  typedef struct packed {
    logic                 valid;
    enf_kind_e            kind;
    enf_source_e          source;
    logic                 truncated;
    enf_err_code_e        error;
    logic [WordWidth-1:0] data;
  } enf_ingress_port_t;

  // test-port word dropped for ownership
  typedef struct packed {
    logic                 valid;
    logic [WordWidth-1:0] data;
  } enf_ingress_drop_t;

  function automatic enf_source_e source_of_owner(input enf_owner_e owner);
    unique case (owner)
      OWNER_TAP:  return SRC_TAP;
      OWNER_AXIS: return SRC_AXIS;
      default:    return SRC_TEST_PORT;
    endcase
  endfunction

endpackage
