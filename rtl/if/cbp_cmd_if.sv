// Slot commands, sweeps and the decode context from the controller to the datapath
interface cbp_cmd_if;
  import cbp_pkg::*;

  cbp_cmd_t                  cmd;
  cbp_sweep_t                sweep;
  logic        [EPOCH_W-1:0] epoch;
  cbp_ctx_t                  ctx;
  cbp_colmap_t               colmap;

  modport ctrl(output cmd, output sweep, output epoch, output ctx, output colmap);
  modport unit(input cmd, input sweep, input epoch, input ctx, input colmap);
endinterface
