// Error log: first error record, per-class counts and the interrupt status.
module iny_maint_log
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // unit sources
    input logic       [ NumBanks-1:0] ecc_corrected,
    input logic       [NumErrSrc-1:0] err_valid,
    input err_event_t                 err             [NumErrSrc],
    input logic                       err_line_unknown,

    // maintenance sources
    input logic                      flush_error,
    input logic       [         1:0] clf_err_valid,
    input err_event_t                clf_err        [       2],
    input logic       [NumBanks-1:0] sweep_lost,
    input line_addr_t                sweep_lost_line[NumBanks],

    // register writes
    input logic                     first_clear,
    input logic [NumErrClasses-1:0] count_clear,
    input logic                     irq_clear,
    input logic [NumErrClasses-1:0] irq_clear_mask,
    input logic [NumErrClasses-1:0] irq_enable,

    // register values after this edge
    output logic                                 first_valid_next,
    output logic                                 first_is_uqid_next,
    output logic                                 first_unknown_next,
    output err_event_t                           first_error_next,
    output logic       [NumErrClasses-1:0][31:0] err_count_next,
    output logic       [NumErrClasses-1:0]       irq_status_next,
    output logic                                 irq
);

  localparam int unsigned NumLocalErr = 3 + NumBanks;  // flush error, two timeouts, sweep losses
  localparam int unsigned NumLogSrc = NumErrSrc + NumLocalErr;
  localparam int unsigned ClassEventW = $clog2(NumLogSrc + 1);

  // SOURCES
  // Events raised in the maintenance unit join the unit sources. The first error takes the lowest
  // class seen in the cycle, then the first source of that class.
  logic [NumLogSrc-1:0] log_valid;
  err_event_t log_event[NumLogSrc];
  logic [NumErrClasses-1:0] class_hit;
  logic [NumErrClasses-1:0][ClassEventW-1:0] class_events;
  logic [NumErrClasses-1:0] first_class_hit;
  err_class_e first_class;
  logic first_pick_valid;
  logic first_pick_is_uqid;
  logic first_pick_found;
  err_event_t first_pick;
  logic first_valid;
  logic first_is_uqid;
  logic first_pick_unknown;
  logic first_unknown;
  err_event_t first_error;
  logic [NumErrClasses-1:0][31:0] err_count;
  logic [NumErrClasses-1:0] irq_status;

  always_comb begin
    for (int source = 0; source < NumErrSrc; source++) begin
      log_valid[source] = err_valid[source];
      log_event[source] = err[source];
    end
    log_valid[NumErrSrc] = flush_error;
    log_event[NumErrSrc] = '{err_class: ERR_FLUSH, tag: '0, line: '0};
    for (int lane = 0; lane < 2; lane++) begin
      log_valid[NumErrSrc+1+lane] = clf_err_valid[lane];
      log_event[NumErrSrc+1+lane] = clf_err[lane];
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      log_valid[NumErrSrc+3+bank] = sweep_lost[bank];
      log_event[NumErrSrc+3+bank] = '{err_class: ERR_DIRTY_LOST, tag: '0, line: sweep_lost_line[bank]};
    end
  end

  // CLASS COUNTS
  always_comb begin
    class_hit = '0;
    class_events = '0;
    class_events[ERR_ECC_CORRECTED] = ClassEventW'($countones(ecc_corrected));
    if (ecc_corrected != '0) class_hit[ERR_ECC_CORRECTED] = 1'b1;
    for (int source = 0; source < NumLogSrc; source++) begin
      if (log_valid[source]) begin
        class_hit[log_event[source].err_class] = 1'b1;
        class_events[log_event[source].err_class] = class_events[log_event[source].err_class] + 1'b1;
      end
    end
  end

  // FIRST ERROR PICK
  always_comb begin
    first_class_hit = class_hit;
    first_class_hit[ERR_ECC_CORRECTED] = 1'b0;
    first_pick_valid = (first_class_hit != '0);
    first_class = ERR_FLUSH;
    for (int class_index = NumErrClasses - 1; class_index >= 0; class_index--) begin
      if (first_class_hit[class_index]) first_class = err_class_e'(class_index);
    end

    first_pick_found = 1'b0;
    first_pick_is_uqid = 1'b0;
    first_pick_unknown = 1'b0;
    first_pick = '0;
    for (int source = 0; source < NumLogSrc; source++) begin
      if (log_valid[source] && (log_event[source].err_class == first_class) && !first_pick_found) begin
        first_pick_found = 1'b1;
        first_pick_is_uqid = (source == ErrSrcSnp);
        first_pick_unknown = (source == ErrSrcH2d) && err_line_unknown;
        first_pick = log_event[source];
      end
    end
  end

  // RECORD, COUNTS AND STATUS
  always_comb begin
    first_valid_next   = first_valid;
    first_is_uqid_next = first_is_uqid;
    first_unknown_next = first_unknown;
    first_error_next   = first_error;
    // A write that clears VALID clears the record too. An error in that cycle loads it, because
    // the event wins.
    if (first_clear) begin
      first_valid_next   = first_pick_valid;
      first_is_uqid_next = first_pick_valid && first_pick_is_uqid;
      first_unknown_next = first_pick_valid && first_pick_unknown;
      first_error_next   = first_pick_valid ? first_pick : '0;
    end else if (!first_valid && first_pick_valid) begin
      first_valid_next   = 1'b1;
      first_is_uqid_next = first_pick_is_uqid;
      first_unknown_next = first_pick_unknown;
      first_error_next   = first_pick;
    end

    for (int class_index = 0; class_index < NumErrClasses; class_index++) begin
      // Events in the cycle of a clearing write are counted from zero, so none is lost.
      err_count_next[class_index] = err_count[class_index];
      if (count_clear[class_index]) begin
        err_count_next[class_index] = 32'(class_events[class_index]);
      end else if (class_events[class_index] != '0) begin
        err_count_next[class_index] = (err_count[class_index] > ~32'(class_events[class_index])) ?
            '1 : err_count[class_index] + 32'(class_events[class_index]);
      end
    end

    // An event in the same cycle as a clearing write keeps its bit set.
    if (irq_clear) begin
      irq_status_next = (irq_status & ~irq_clear_mask) | class_hit;
    end else begin
      irq_status_next = irq_status | class_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
      first_is_uqid <= 1'b0;
      first_unknown <= 1'b0;
      first_error <= '0;
      err_count <= '0;
      irq_status <= '0;
    end else begin
      first_valid <= first_valid_next;
      first_is_uqid <= first_is_uqid_next;
      first_unknown <= first_unknown_next;
      first_error <= first_error_next;
      err_count <= err_count_next;
      irq_status <= irq_status_next;
    end
  end

  // INTERRUPT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_enable);
    end
  end

endmodule
