// Write bursts between the AXI ports and the ordering unit.
interface iny_ord_if;
  import iny_pkg::*;

  // burst opened at AW accept
  logic [NumPorts-1:0] open_valid;
  burst_t open_burst[NumPorts];
  burst_lines_t open_lines[NumPorts];

  // every line of the burst complete
  logic [NumPorts-1:0] done_valid;
  burst_t done_burst[NumPorts];
  logic [NumPorts-1:0] done_error;

  // ordered-ID fence
  logic [NumPorts-1:0] weak_issue;  // a weak line operation entered a bank
  logic [NumPorts-1:0] weak_pending;  // earlier weak writes still outstanding
  logic [NumPorts-1:0] weak_orphaned;  // an orphaned weak write of the port holds the fence

  // a write line failed at the fence without entering a bank
  logic [NumPorts-1:0] fail_valid;
  burst_t fail_burst[NumPorts];

  modport port(
      output open_valid,
      output open_burst,
      output open_lines,
      input done_valid,
      input done_burst,
      input done_error,
      output weak_issue,
      input weak_pending,
      input weak_orphaned,
      output fail_valid,
      output fail_burst
  );
  modport ord(
      input open_valid,
      input open_burst,
      input open_lines,
      output done_valid,
      output done_burst,
      output done_error,
      input weak_issue,
      output weak_pending,
      output weak_orphaned,
      input fail_valid,
      input fail_burst
  );
endinterface
