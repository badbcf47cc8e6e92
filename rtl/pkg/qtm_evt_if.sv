// Error and status event

interface qtm_evt_if;
  import qtm_pkg::*;

  evt_t evt;

  modport src(output evt);
  modport dst(input evt);
endinterface
