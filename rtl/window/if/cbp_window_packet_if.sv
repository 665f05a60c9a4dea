// Finished commit packet from the commit engine to the egress, valid/ready
interface cbp_window_packet_if;
  import cbp_window_pkg::*;

  logic                                  valid;
  logic                                  ready;
  lanes_t             [FRAME_BLOCKS-1:0] frame;
  cbp_window_status_t                    status;

  modport commit(output valid, input ready, output frame, output status);
  modport egress(input valid, output ready, input frame, input status);
endinterface
