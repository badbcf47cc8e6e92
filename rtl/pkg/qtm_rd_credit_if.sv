// Read response entries of one transmitter, reserved at acceptance

interface qtm_rd_credit_if;
  // A table entry outside the PIO reserve is free and not yet reserved
  logic avail;
  // Reserve one entry, only while avail is high
  logic take;

  modport tx(output avail, input take);
  modport acc(input avail, output take);
endinterface
