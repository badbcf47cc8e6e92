// Checker outputs into self-check

interface qtm_check_if #(
    parameter int unsigned Rails = 1
);
  logic [Rails-1:0][1:0] rails;  // two-rail pairs, 01 or 10 when good
  logic fatal;  // parity, illegal state or uncorrectable error

  modport src(output rails, fatal);
  modport dst(input rails, fatal);
endinterface
