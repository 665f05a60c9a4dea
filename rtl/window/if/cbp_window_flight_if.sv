// Windows handed from the emitter to the commit engine, one per last syndrome beat
interface cbp_window_flight_if;
  import cbp_window_pkg::*;

  logic                           push;
  cbp_window_flight_t             window;
  logic               [TYPES-1:0] in_flight;
  logic                           draining;

  modport emit(output push, output window, input in_flight, output draining);
  modport commit(input push, input window, output in_flight, input draining);
endinterface
