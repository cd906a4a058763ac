// =============================================================================
// vhq_tb_qm.sv
// Queue-manager model with response faults
// =============================================================================

module vhq_tb_qm
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_QUEUES     = QUEUES_MAX,
    parameter int unsigned RESPONSE_LIMIT = 4096
) (
    input logic clk,
    input logic rst_n,

    output logic               enq_valid,
    input  logic               enq_ready,
    output logic [QUEUE_W-1:0] enq_queue,
    output logic [  LEN_W-1:0] enq_length,

    input  logic               deq_valid,
    output logic               deq_ready,
    input  logic [QUEUE_W-1:0] deq_queue,
    input  logic [  TAG_W-1:0] deq_tag,

    output logic               rsp_valid,
    output logic [QUEUE_W-1:0] rsp_queue,
    output logic [  TAG_W-1:0] rsp_tag,
    output logic               rsp_length_valid,
    output logic [  LEN_W-1:0] rsp_length
);

  typedef struct {
    int queue;
    int length;
  } event_t;

  typedef struct {
    longint due;
    longint serial;
    int     queue;
    int     tag;
    bit     length_valid;
    int     length;
    bit     fault;
  } response_t;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  int unsigned enq_percent;
  int unsigned ready_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned lose_percent;
  int unsigned late_percent;
  int unsigned dup_percent;
  int unsigned strip_percent;
  int unsigned late_delay;
  bit          rsp_hold;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  event_t      pending          [         $];
  int          stored           [QUEUES_MAX] [$];
  longint      last_due         [QUEUES_MAX];
  response_t   responses        [         $];
  longint      cycle;
  longint      serial;
  bit          enq_hold;

  longint      count_enqueued;
  longint      count_dequeued;
  longint      count_responses;
  longint      count_lost;
  longint      count_late;
  longint      count_duplicated;
  longint      count_stripped;
  longint      count_skipped;
  int          errors;

  initial begin
    enq_percent   = 100;
    ready_percent = 100;
    latency_min   = 1;
    latency_max   = 24;
    lose_percent  = 0;
    late_percent  = 0;
    dup_percent   = 0;
    strip_percent = 0;
    late_delay    = RSP_TIMEOUT_RESET + 64;
    rsp_hold      = 1'b0;
    enq_hold      = 1'b0;
    cycle         = 0;
    errors        = 0;
    clear();
  end

  function automatic void clear();
    pending.delete();
    responses.delete();
    foreach (stored[q]) begin
      stored[q].delete();
      last_due[q] = 0;
    end
    serial           = 0;
    count_enqueued   = 0;
    count_dequeued   = 0;
    count_responses  = 0;
    count_lost       = 0;
    count_late       = 0;
    count_duplicated = 0;
    count_stripped   = 0;
    count_skipped    = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus interface
  // ---------------------------------------------------------------------------

  function automatic void store(input int queue, input int length);
    event_t e;
    e.queue  = queue;
    e.length = length;
    pending.push_back(e);
  endfunction

  function automatic int held(input int queue);
    return stored[queue].size();
  endfunction

  function automatic int waiting();
    return pending.size();
  endfunction

  function automatic longint total_held();
    longint n = 0;
    foreach (stored[q]) n += stored[q].size();
    return n;
  endfunction

  function automatic bit idle();
    foreach (responses[i]) if (!responses[i].fault) return 1'b0;
    return pending.size() == 0 && !enq_valid && total_held() == 0;
  endfunction

  // A response that answers no command, sent in the next free cycle
  function automatic void inject(input int queue, input int tag);
    response_t r;
    r.queue        = queue;
    r.tag          = tag;
    r.length_valid = 1'b0;
    r.length       = 0;
    r.fault        = 1'b1;
    r.serial       = serial++;
    r.due          = cycle;
    responses.push_back(r);
  endfunction

  function automatic bit tag_in_use(input int tag);
    foreach (responses[i]) if (!responses[i].fault && responses[i].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Enqueue events
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid  <= 1'b0;
      enq_queue  <= '0;
      enq_length <= '0;
    end else begin
      // a frame for a queue outside the build is dropped by the block
      if (enq_valid && enq_ready && enq_queue < NUM_QUEUES) begin
        stored[enq_queue].push_back(int'(enq_length));
        count_enqueued++;
      end
      if (enq_valid && enq_ready) begin
        void'(pending.pop_front());
      end
      if ((!enq_valid || enq_ready) && pending.size() != 0 && !enq_hold &&
          ($urandom % 100) < enq_percent) begin
        enq_valid  <= 1'b1;
        enq_queue  <= QUEUE_W'(pending[0].queue);
        enq_length <= LEN_W'(pending[0].length);
      end else if (enq_valid && enq_ready) begin
        enq_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeue commands
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_ready <= 1'b0;
    end else begin
      if (deq_valid && deq_ready) accept(int'(deq_queue), int'(deq_tag));
      deq_ready <= ($urandom % 100) < ready_percent;
    end
  end

  function automatic void accept(input int queue, input int tag);
    response_t r;
    int        behind;
    int        draw;
    if (stored[queue].size() == 0) begin
      errors++;
      $error("QM cycle %0d: dequeue of queue %0d, which holds no frame", cycle, queue);
      return;
    end
    void'(stored[queue].pop_front());
    count_dequeued++;
    behind         = HEAD_SLOTS - 1;
    r.queue        = queue;
    r.tag          = tag;
    r.length_valid = stored[queue].size() > behind;
    r.length       = r.length_valid ? stored[queue][behind] : 0;
    r.fault        = 1'b0;
    r.serial       = serial++;
    r.due          = cycle + latency_min + $urandom % (latency_max - latency_min + 1);
    if (r.due < last_due[queue]) r.due = last_due[queue];

    draw = $urandom % 100;
    if (draw < lose_percent) begin
      count_lost++;
      return;
    end
    draw -= lose_percent;
    if (draw >= 0 && draw < late_percent) begin
      r.due   = cycle + late_delay + $urandom % 64;
      r.fault = 1'b1;
      responses.push_back(r);
      count_late++;
      return;
    end
    draw -= late_percent;
    if (r.length_valid && draw >= 0 && draw < strip_percent) begin
      r.length_valid = 1'b0;
      r.length       = 0;
      count_stripped++;
    end
    last_due[queue] = r.due;
    responses.push_back(r);
    if (($urandom % 100) < dup_percent) begin
      r.due    = r.due + 1 + $urandom % 4;
      r.serial = serial++;
      r.fault  = 1'b1;
      responses.push_back(r);
      count_duplicated++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Responses, one a cycle, earliest due first
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid        <= 1'b0;
      rsp_queue        <= '0;
      rsp_tag          <= '0;
      rsp_length_valid <= 1'b0;
      rsp_length       <= '0;
      clear();
    end else begin
      int pick;
      cycle++;
      pick = -1;
      // a hold stores up due responses, which then leave one per cycle
      if (!rsp_hold)
        foreach (responses[i]) begin
          if (responses[i].due <= cycle &&
            (pick < 0 || responses[i].due < responses[pick].due ||
             (responses[i].due == responses[pick].due &&
              responses[i].serial < responses[pick].serial)))
            pick = i;
        end
      rsp_valid <= 1'b0;
      if (pick >= 0) begin
        response_t r;
        r = responses[pick];
        responses.delete(pick);
        // A faulty copy whose tag was handed out again is held back, because
        // it would match the new command by the tag's design limit.
        if (r.fault && tag_in_use(r.tag)) begin
          count_skipped++;
        end else begin
          rsp_valid        <= 1'b1;
          rsp_queue        <= QUEUE_W'(r.queue);
          rsp_tag          <= TAG_W'(r.tag);
          rsp_length_valid <= r.length_valid;
          rsp_length       <= LEN_W'(r.length);
          count_responses++;
        end
      end
      if (responses.size() > RESPONSE_LIMIT) begin
        errors++;
        $error("QM: %0d responses pending", responses.size());
      end
    end
  end

endmodule
