// Performance and error events into the counters and error log.
interface iny_event_if;
  import iny_pkg::*;

  // performance pulses
  logic [NumBanks-1:0] lookup;
  logic [NumBanks-1:0] hit;
  logic [NumBanks-1:0] miss;
  logic [NumBanks-1:0] eviction;
  logic snoop;
  logic pull;

  // errors
  logic [NumBanks-1:0] ecc_corrected;
  logic [NumBanks-1:0] ecc_injected;  // the armed injection was applied
  logic [NumErrSrc-1:0] err_valid;
  err_event_t err[NumErrSrc];

  modport bank(output lookup, output hit, output miss, output eviction);
  modport databank(output ecc_corrected, output ecc_injected, output err_valid, output err);
  modport source(output snoop, output pull, output err_valid, output err);
  modport maint(
      input lookup,
      input hit,
      input miss,
      input eviction,
      input snoop,
      input pull,
      input ecc_corrected,
      input ecc_injected,
      input err_valid,
      input err
  );
endinterface
