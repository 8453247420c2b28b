// Active configuration set of one domain
interface wtb_cfg_if;
  import wtb_pkg::*;

  cfg_t active;
  logic load;

  modport src(output active, output load);

  modport dst(input active, input load);
endinterface
