// Maintenance walker driver

class pb_tb_walker;
  virtual pb_bank_tb_if vif;
  pb_pkg::pb_walk_req_t pending[$];
  int waiting[int];
  pb_pkg::pb_walk_op_e sent_op[int];
  int answered = 0;
  int expected = 0;
  int retries = 0;
  longint started_at = 0;
  longint finished_at = -1;

  // Collect the bank's write-backs, as the maintenance engine does during a flushing command
  bit collect = 0;

  function new(virtual pb_bank_tb_if vif);
    this.vif = vif;
  endfunction

  // Queue a WALK_INIT for every set
  function void start_init();
    pb_pkg::pb_walk_req_t req;
    pending.delete();
    waiting.delete();
    for (int set = 0; set < pb_pkg::SETS_PER_BANK; set++) begin
      req.op = pb_pkg::WALK_INIT;
      req.set = pb_pkg::pb_set_t'(set);
      req.way = '0;
      pending.push_back(req);
    end
    answered = 0;
    expected = pb_pkg::SETS_PER_BANK;
    retries = 0;
    started_at = pb_tb_log::cycle;
    finished_at = -1;
  endfunction

  // Queue one operation
  function void add(pb_pkg::pb_walk_op_e op, int set, int way);
    pb_pkg::pb_walk_req_t req;
    req.op = op;
    req.set = pb_pkg::pb_set_t'(set);
    req.way = pb_pkg::pb_way_t'(way);
    pending.push_back(req);
    expected++;
    finished_at = -1;
  endfunction

  function bit done();
    return answered == expected && pending.size() == 0;
  endfunction

  function void drive();
    vif.i_walk_valid = pending.size() > 0;
    vif.i_walk = pending.size() > 0 ? pending[0] : '0;
    vif.i_wb_collect = collect;
  endfunction

  function void sample();
    pb_pkg::pb_walk_rsp_t rsp;
    int key;
    if (vif.i_walk_valid && vif.o_walk_ready === 1) begin
      key = int'(pending[0].set) * pb_pkg::NUM_WAYS + int'(pending[0].way);
      if (!waiting.exists(key)) waiting[key] = 0;
      waiting[key]++;
      sent_op[key] = pending[0].op;
      pb_tb_log::debug($sformatf("walker: %s set %0d way %0d accepted", pending[0].op.name(), pending[0].set, pending[0].way));
      void'(pending.pop_front());
    end
    if (vif.o_walk_rsp_valid === 1) begin
      rsp = vif.o_walk_rsp;
      key = int'(rsp.set) * pb_pkg::NUM_WAYS + int'(rsp.way);
      if (answered >= pb_pkg::SETS_PER_BANK) pb_tb_log::debug($sformatf("walker: %s for set %0d way %0d", rsp.status.name(), rsp.set, rsp.way));
      if (!waiting.exists(key) || waiting[key] == 0) begin
        pb_tb_log::error($sformatf("walker answer for set %0d way %0d, which has no operation outstanding", rsp.set, rsp.way));
        return;
      end
      waiting[key]--;
      case (rsp.status)
        pb_pkg::WALK_DONE: answered++;
        pb_pkg::WALK_RETRY: begin
          pb_pkg::pb_walk_req_t req;
          req.op = sent_op[key];
          req.set = rsp.set;
          req.way = rsp.way;
          pending.push_back(req);
          retries++;
        end
        default: begin
          pb_tb_log::error($sformatf("walker answer %s for set %0d way %0d", rsp.status.name(), rsp.set, rsp.way));
          answered++;
        end
      endcase
      if (done() && finished_at < 0) finished_at = pb_tb_log::cycle;
    end
  endfunction

  function void on_reset();
    collect = 0;
    pending.delete();
    waiting.delete();
    answered = 0;
    expected = 0;
  endfunction
endclass
