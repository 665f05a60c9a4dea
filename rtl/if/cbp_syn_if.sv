// Queued syndrome from the ingress, taken by the controller at decode start
interface cbp_syn_if;
  import cbp_pkg::*;

  logic                            valid;
  logic                            take;
  cbp_job_t                        job;
  logic     [MB_MAX-1:0][ZMAX-1:0] syndrome;
  logic     [ AGE_W-1:0]           age;

  modport ing(output valid, output job, output syndrome, output age, input take);
  modport ctrl(input valid, input job, input age, output take);
  modport cn(input syndrome, input take);
endinterface
