interface enf_tap_if;

  logic tck;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;

endinterface
