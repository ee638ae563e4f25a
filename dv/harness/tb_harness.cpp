// ============================================================================
// tb_harness.cpp
// Host, AXI, MMU and APB models around ncv_top
// ============================================================================

#include "tb_harness.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <sstream>

#include "Vncv_tb.h"
#include "ncv_model.h"
#include "verilated.h"

namespace tb {

namespace {

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

constexpr unsigned kReadIds  = 48;
constexpr unsigned kWriteIds = 16;
constexpr unsigned kBeat     = 32;

}  // namespace

std::string access_form(const ncv::Decoded &d) {
  if (d.kind != ncv::Kind::Load && d.kind != ncv::Kind::Store) return "";
  std::string form;
  if (d.whole) form = "whole-register";
  else if (d.mask) form = "mask";
  else if (d.ff) form = "fault-only-first";
  else if (d.mop == 2) form = "strided";
  else if (d.indexed) form = d.ordered ? "ordered indexed" : "unordered indexed";
  else form = "unit-stride";
  if (!d.whole && d.nf > 1) form += " segment";
  return form + (d.kind == ncv::Kind::Load ? " load" : " store");
}

// ----------------------------------------------------------------------------
// Bookkeeping types
// ----------------------------------------------------------------------------

struct Harness::Record {
  uint64_t      seq        = 0;
  int           prog       = -1;
  bool          wrong      = false;
  ncv::Request  request;
  unsigned      rob        = 0;
  unsigned      tags       = 0;
  bool          reported   = false;
  RtlCompletion completion;
  uint64_t      commit_at  = 0;
  bool          pair       = false;  // a trap commit that waits for a branch event
};

struct Harness::Branch {
  unsigned tag         = 0;
  uint64_t open_seq    = 0;
  bool     placed      = false;
  bool     mispredict  = false;
  uint64_t event_cycle = 0;
  size_t   resume_prog = 0;
  bool     pair        = false;  // a resolve that waits for a kill or its opener
};

struct Harness::ReadTxn {
  unsigned id          = 0;
  uint64_t addr        = 0;
  unsigned len         = 0;
  unsigned sent        = 0;
  uint64_t ready_cycle = 0;
  bool     lost        = false;
  bool     released    = false;  // answered late by release_lost_reads()
  int      hold        = -1;  // rule of read_holds, or -1
  unsigned pause_at    = 0;   // beats sent before a pause, 0 none
  uint64_t resume      = 0;   // first cycle after the pause
};

struct Harness::WriteTxn {
  unsigned id          = 0;
  uint64_t addr        = 0;
  unsigned len         = 0;
  unsigned received    = 0;
  uint64_t aw_cycle    = 0;
  uint64_t w_open      = 0;  // first cycle W beats are taken under +w_hold
  uint64_t b_cycle     = 0;
  unsigned error       = 0;  // BRESP
  bool     lost        = false;
  bool     held        = false;  // B held by hold_b()
  bool     released    = false;  // let go by release_b()

  // Bytes for the bus memory at the B handshake under writes_at_b
  std::vector<std::pair<uint64_t, uint8_t>> deferred;
};

struct Harness::MmuTxn {
  unsigned slot        = 0;
  uint64_t vpn         = 0;
  bool     store       = false;
  uint64_t ready_cycle = 0;
};

// ----------------------------------------------------------------------------
// Construction and reset
// ----------------------------------------------------------------------------

Harness::Harness(int argc, char **argv, uint64_t seed)
    : rng(seed), model_memory(pages, phys), context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  for (int k = 1; k < argc; k++)
    if (std::strcmp(argv[k], "+verbose") == 0) verbose = true;
    else if (std::strncmp(argv[k], "+commit_same=", 13) == 0) commit_same_override = std::atof(argv[k] + 13);
    else if (std::strncmp(argv[k], "+apb_delay=", 11) == 0) apb_delay = unsigned(std::atoi(argv[k] + 11));
    else if (std::strcmp(argv[k], "+w_after_aw") == 0) axi.w_after_aw = true;
    else if (std::strncmp(argv[k], "+w_hold=", 8) == 0) axi.w_hold = unsigned(std::atoi(argv[k] + 8));
    else if (std::strncmp(argv[k], "+read_latency=", 14) == 0) {
      unsigned low = 0, high = 0;
      if (std::sscanf(argv[k] + 14, "%u:%u", &low, &high) != 2 || low < 1 || high < low) {
        std::fprintf(stderr, "+read_latency=MIN:MAX needs 1 <= MIN <= MAX\n");
        std::exit(2);
      }
      axi.read_spread = std::make_pair(low, high);
    }
  top_.reset(new Vncv_tb(context_.get()));
  // A strided store through x0 whose segment lies inside one 32-byte block
  // writes all its elements as one beat, so each byte is expected once, with
  // the value of any of its elements.
  model_memory.on_write = [this](uint64_t paddr, uint8_t value) {
    auto &queue = pending_bytes_[paddr];
    if (current_merged_ && !queue.empty() && queue.back().seq == current_seq_) {
      queue.back().merged.push_back(value);
      return;
    }
    queue.push_back(PendingByte{current_seq_, value, current_unordered_, {}});
    pending_byte_count_++;
  };
  // Every input starts at zero, whatever the random initialization. Both
  // resets fall after the first evaluation, so the asynchronous reset sees an
  // edge before the first clock.
  top_->clk_i            = 0;
  top_->rst_ni           = 1;
  top_->axi_rst_ni       = 1;
  top_->dispatch_valid_i = 0;
  top_->insn_i           = 0;
  top_->rs1_i            = 0;
  top_->rs2_i            = 0;
  top_->vtype_i          = 0;
  top_->vl_i             = 0;
  top_->vstart_i         = 0;
  top_->frm_i            = 0;
  top_->vxrm_i           = 0;
  top_->tags_i           = 0;
  top_->commit_i         = 0;
  top_->kill_valid_i     = 0;
  top_->kill_all_i       = 0;
  top_->kill_tag_i       = 0;
  top_->resolve_valid_i  = 0;
  top_->resolve_tag_i    = 0;
  top_->cmpl_ready_i     = 0;
  top_->mmu_req_ready_i  = 0;
  top_->mmu_rsp_valid_i  = 0;
  top_->mmu_rsp_slot_i   = 0;
  top_->mmu_rsp_ppn_i    = 0;
  top_->mmu_rsp_size_i   = 0;
  top_->mmu_rsp_perm_r_i = 0;
  top_->mmu_rsp_perm_w_i = 0;
  top_->mmu_rsp_fault_i  = 0;
  top_->tlb_flush_i      = 0;
  top_->aw_ready_i       = 0;
  top_->w_ready_i        = 0;
  top_->b_valid_i        = 0;
  top_->b_id_i           = 0;
  top_->b_resp_i         = 0;
  top_->ar_ready_i       = 0;
  top_->r_valid_i        = 0;
  top_->r_id_i           = 0;
  top_->r_resp_i         = 0;
  top_->r_last_i         = 0;
  for (unsigned word = 0; word < 8; word++) top_->r_data_i[word] = 0;
  top_->paddr_i   = 0;
  top_->psel_i    = 0;
  top_->penable_i = 0;
  top_->pwrite_i  = 0;
  top_->pwdata_i  = 0;
  top_->pstrb_i   = 0;
  top_->eval();
  top_->rst_ni     = 0;
  top_->axi_rst_ni = 0;
  top_->eval();
}

Harness::~Harness() { top_->final(); }

void Harness::preload(uint64_t vaddr, const std::vector<uint8_t> &data) {
  for (size_t k = 0; k < data.size(); k++) {
    uint64_t paddr = 0;
    if (pages.translate(vaddr + k, false, paddr)) {
      uint64_t base = 0;
      const PageEntry *entry = pages.lookup(vaddr + k, &base);
      if (!entry) continue;
      paddr = (entry->ppn << 12) + (vaddr + k - base);
    }
    phys.write8(paddr, data[k]);
    model_memory.bytes[paddr] = data[k];
  }
}

void Harness::preload64(uint64_t vaddr, uint64_t value) {
  std::vector<uint8_t> data(8);
  for (unsigned k = 0; k < 8; k++) data[k] = uint8_t(value >> (8 * k));
  preload(vaddr, data);
}

void Harness::check_reset_outputs() {
  bool quiet = !top_->dispatch_ready_o && !top_->cmpl_valid_o && !top_->mmu_req_valid_o &&
               !top_->aw_valid_o && !top_->w_valid_o && !top_->ar_valid_o && !top_->b_ready_o &&
               !top_->r_ready_o && !top_->pready_o;
  checker.expect(quiet, cycle_, "a valid or ready output is high during reset");
}

void Harness::reset(unsigned cycles, bool with_axi) {
  in_reset_        = true;
  top_->rst_ni     = 0;
  top_->axi_rst_ni = with_axi ? 0 : 1;
  for (unsigned k = 0; k < cycles; k++) {
    step();
    check_reset_outputs();
  }

  // Everything outstanding with the unit is dropped
  records_.clear();
  branches_.clear();
  mmu_txns_.clear();
  slot_busy_[0] = slot_busy_[1] = false;
  dispatch_pending_ = false;
  pending_tags_     = 0;
  wrong_path_mode_  = false;
  next_rob_         = 0;
  if (with_axi) {
    reads_.clear();
    writes_.clear();
    w_beats_.clear();
    r_active_ = false;
    b_active_ = false;
  }

  // The register file is cleared to zero after reset
  ncv::AgnosticPolicy policy = model.policy;
  model                      = ncv::Model();
  model.policy               = policy;

  top_->rst_ni     = 1;
  top_->axi_rst_ni = 1;
  in_reset_        = false;
  last_progress_   = cycle_;
}

void Harness::new_program() {
  program.clear();
  next_prog_ = 0;
  restart_vstart_.clear();
  cmpl_cycles.clear();
  dispatch_cycles.clear();
}

void Harness::reset_axi_only(unsigned cycles) {
  top_->axi_rst_ni = 0;
  for (unsigned k = 0; k < cycles; k++) step();
  reads_.clear();
  writes_.clear();
  w_beats_.clear();
  r_active_        = false;
  b_active_        = false;
  top_->axi_rst_ni = 1;
}

bool Harness::wait_ready(unsigned limit) {
  for (unsigned k = 0; k < limit; k++) {
    top_->clk_i = 0;
    top_->eval();
    if (top_->dispatch_ready_o) return true;
    step();
  }
  return false;
}

// ----------------------------------------------------------------------------
// One clock cycle
// ----------------------------------------------------------------------------

void Harness::step() {
  top_->clk_i = 0;
  drive_inputs();
  top_->eval();
  host_decide_commit();
  top_->eval();
  sample_and_update();
  cycle_++;
  context_->timeInc(1);
}

void Harness::drive_inputs() {
  host_drive();
  axi_drive();
  mmu_drive();
}

// ----------------------------------------------------------------------------
// Host model: dispatch, kill, resolve
// ----------------------------------------------------------------------------

ncv::Request Harness::next_request(bool &wrong) {
  wrong = false;
  if (wrong_path_mode_) {
    wrong = true;
    return wrong_path();
  }
  ncv::Request request = program[next_prog_].request;
  auto         restart = restart_vstart_.find(next_prog_);
  if (restart != restart_vstart_.end()) request.vstart = restart->second;
  return request;
}

void Harness::host_drive() {
  top_->commit_i        = 0;
  top_->kill_valid_i    = 0;
  top_->kill_all_i      = 0;
  top_->kill_tag_i      = 0;
  top_->resolve_valid_i = 0;
  top_->resolve_tag_i   = 0;
  cmpl_ready_now_       = in_reset_ ? false : rng.chance(host.cmpl_ready);
  if (in_reset_) {
    top_->dispatch_valid_i = 0;
    top_->cmpl_ready_i     = 0;
    return;
  }

  // Directed operations
  resolving_    = false;
  resolved_seq_ = UINT64_MAX;
  if (directed_cycle) {
    const HostCycle &directed = *directed_cycle;
    if (directed.kill_all) inject = Injection{false, true, 0};
    else if (directed.kill >= 0) inject = Injection{true, false, unsigned(directed.kill)};
    if (directed.resolve >= 0) resolve_tag(unsigned(directed.resolve));
  }

  // Kills. A kill-all waits while the unit would accept a waiting dispatch,
  // because that instruction would survive the kill-all out of program order.
  bool killing = false;
  if (inject) {
    top_->kill_valid_i = 1;
    top_->kill_all_i   = inject->kill_all;
    top_->kill_tag_i   = inject->tag;
    killing            = true;
  } else if (host.kill_all_rate > 0 && rng.chance(host.kill_all_rate) && !records_.empty() &&
             !(dispatch_pending_ &&
               (pending_wrong_ || (pending_tags_ | forced_tags_) || top_->dispatch_ready_o))) {
    inject             = Injection{false, true, 0};
    top_->kill_valid_i = 1;
    top_->kill_all_i   = 1;
    killing            = true;
  }

  // Branch events, at most one kill and one resolve a cycle
  for (size_t k = 0; k < branches_.size() && !directed_cycle && !killing; k++) {
    Branch &branch = branches_[k];
    if (!branch.placed || !branch.mispredict || cycle_ < branch.event_cycle) continue;
    if (dispatch_pending_ && pending_wrong_) {
      wrong_left_ = 0;
      continue;
    }
    inject             = Injection{true, false, branch.tag};
    top_->kill_valid_i = 1;
    top_->kill_tag_i   = branch.tag;
    killing            = true;
  }
  for (size_t k = 0; k < branches_.size() && !directed_cycle && !resolving_; k++) {
    const Branch &branch = branches_[k];
    if (!branch.placed || branch.mispredict || cycle_ < branch.event_cycle) continue;
    bool opener_next = !records_.empty() && records_.front().seq == branch.open_seq &&
                       records_.front().reported;
    if (branch.pair && !killing && !opener_next && cycle_ < branch.event_cycle + host.pair_window)
      continue;
    resolve_tag(branch.tag);
  }
  top_->cmpl_ready_i = cmpl_ready_now_;

  // Dispatch stops once an instruction that discards younger ones has been
  // reported, unless the test asks for more, and the window stays below the
  // ROB size
  bool flush_reported = false;
  for (const Record &record : records_)
    if (record.reported && !host.dispatch_after_trap &&
        (record.completion.exc || record.completion.vl_trim || record.completion.hw_err))
      flush_reported = true;
  if (killing && inject && inject->kill && !inject->kill_all) {
    for (const Branch &branch : branches_)
      if (branch.tag == inject->tag && branch.mispredict) wrong_path_mode_ = false;
  }
  // The host may restart in the kill-all cycle itself, from the oldest
  // program instruction that the kill-all discards
  bool kill_all_now = killing && inject && inject->kill_all;
  restart_now_      = false;
  if (kill_all_now && !dispatch_pending_ && !directed_cycle && rng.chance(0.5)) {
    size_t resume = next_prog_;
    for (const Record &record : records_)
      if (!record.wrong) {
        resume = size_t(record.prog);
        break;
      }
    if (resume < program.size()) {
      bool wrong        = false;
      wrong_path_mode_  = false;
      next_prog_        = resume;
      pending_request_  = next_request(wrong);
      pending_wrong_    = false;
      pending_prog_     = int(resume);
      pending_tags_     = 0;
      dispatch_pending_ = true;
      next_prog_        = resume + 1;
      restart_now_      = true;
    }
  }
  if (!dispatch_pending_ && !flush_reported && records_.size() < max_in_flight && !kill_all_now &&
      !rng.chance(host.dispatch_gap)) {
    bool can_dispatch = wrong_path_mode_ ? (wrong_left_ > 0 && wrong_path)
                                         : next_prog_ < program.size();
    // No branch opens in a kill cycle, because the kill would drop its record
    if (can_dispatch && !wrong_path_mode_ && !killing && host.branch_rate > 0 &&
        branches_.size() < 4 && rng.chance(host.branch_rate)) {
      unsigned used = 0;
      for (const Branch &branch : branches_) used |= 1u << branch.tag;
      for (unsigned tag = 0; tag < 4; tag++) {
        if (used & (1u << tag)) continue;
        Branch branch;
        branch.tag         = tag;
        branch.mispredict  = wrong_path && rng.chance(host.mispredict);
        branch.event_cycle = cycle_ + rng.range(4, host.resolve_max_delay);
        branch.resume_prog = next_prog_;
        branch.pair        = rng.chance(host.pair_events);
        branches_.push_back(branch);
        pending_tags_ |= 1u << tag;
        if (branch.mispredict) {
          wrong_path_mode_ = true;
          wrong_left_      = unsigned(rng.range(1, host.wrong_path_max));
        }
        break;
      }
    }
    if (can_dispatch) {
      bool wrong        = false;
      pending_request_  = next_request(wrong);
      pending_wrong_    = wrong;
      pending_prog_     = wrong ? -1 : int(next_prog_);
      dispatch_pending_ = true;
      if (wrong) wrong_left_--;
      else next_prog_++;
    }
  }

  top_->dispatch_valid_i = dispatch_pending_;
  const ncv::Request &r  = pending_request_;
  top_->insn_i           = r.insn;
  top_->rs1_i            = r.rs1;
  top_->rs2_i            = r.rs2;
  top_->vtype_i          = unsigned(((r.vtype.raw >> 63) << 8) | (r.vtype.raw & 0xff));
  top_->vl_i             = unsigned(r.vl);
  top_->vstart_i         = unsigned(r.vstart);
  top_->frm_i            = r.frm;
  top_->vxrm_i           = r.vxrm;
  top_->tags_i           = pending_tags_ | forced_tags_;
}

// Frees the tag on the pins and in the host's branch list
void Harness::resolve_tag(unsigned tag) {
  top_->resolve_valid_i = 1;
  top_->resolve_tag_i   = tag;
  resolving_            = true;
  if (verbose) std::printf("%8llu resolve tag %u\n", (unsigned long long)cycle_, tag);
  for (size_t k = 0; k < branches_.size(); k++)
    if (branches_[k].tag == tag) {
      if (branches_[k].placed) resolved_seq_ = branches_[k].open_seq;
      branches_.erase(branches_.begin() + long(k));
      break;
    }
}

// Decided after the outputs settle, so a commit can take the completion
// reported in the same cycle
void Harness::host_decide_commit() {
  commit_now_ = false;
  if (in_reset_ || records_.empty()) {
    top_->commit_i = 0;
    return;
  }
  if (directed_cycle) {
    commit_now_    = directed_cycle->commit;
    top_->commit_i = commit_now_;
    return;
  }
  const Record &oldest = records_.front();
  bool          blocked = oldest.wrong || hold_commits;
  for (const Branch &branch : branches_)
    if (branch.placed && oldest.seq >= branch.open_seq) blocked = true;

  // A trap commit discards the dispatch of its cycle, and a kill-all lets
  // that dispatch survive, so the host waits a cycle with the trap commit
  bool trap_now = oldest.reported ? (oldest.completion.exc || oldest.completion.vl_trim ||
                                     oldest.completion.hw_err)
                                  : (top_->cmpl_exc_o || top_->cmpl_vl_trim_o || top_->cmpl_hw_err_o);
  bool kill_all = inject && inject->kill_all;
  if (trap_now && kill_all && top_->dispatch_valid_i) blocked = true;

  // A restart in the kill-all cycle begins with the oldest instruction,
  // which must then stay uncommitted
  if (restart_now_) blocked = true;
  if (oldest.pair && !inject && !resolving_ && !branches_.empty() &&
      cycle_ < oldest.commit_at + host.pair_window)
    blocked = true;

  // The opener of a tag resolved now is committed with it once reported
  bool opener_resolved = resolving_ && resolved_seq_ == oldest.seq;

  if (!blocked) {
    if (oldest.reported && (cycle_ >= oldest.commit_at || opener_resolved)) {
      commit_now_ = true;
    } else if (!oldest.reported && top_->cmpl_valid_o && cmpl_ready_now_ &&
               rng.chance(commit_same_override >= 0 ? commit_same_override : host.commit_same_cycle)) {
      commit_now_ = true;
    }
  }
  top_->commit_i = commit_now_;
}

// ----------------------------------------------------------------------------
// Sampling of every handshake and model update
// ----------------------------------------------------------------------------

void Harness::sample_and_update() {
  bool dispatched = top_->dispatch_valid_i && top_->dispatch_ready_o;
  bool completed  = top_->cmpl_valid_o && top_->cmpl_ready_i;
  RtlCompletion completion;
  if (completed) {
    completion.rob_idx      = top_->cmpl_rob_idx_o;
    completion.exc          = top_->cmpl_exc_o;
    completion.cause        = top_->cmpl_cause_o;
    completion.vstart       = top_->cmpl_vstart_o;
    completion.vl_trim      = top_->cmpl_vl_trim_o;
    completion.vl           = top_->cmpl_vl_o;
    completion.fflags       = top_->cmpl_fflags_o;
    completion.vxsat        = top_->cmpl_vxsat_o;
    completion.hw_err       = top_->cmpl_hw_err_o;
    completion.scalar_valid = top_->cmpl_scalar_valid_o;
    completion.scalar       = top_->cmpl_scalar_o;
  }
  if (verbose && completed)
    std::printf("%8llu complete rob %u exc %d cause %u vstart %llu trim %d vl %llu scalar %d %llx\n",
                (unsigned long long)cycle_, completion.rob_idx, completion.exc, completion.cause,
                (unsigned long long)completion.vstart, completion.vl_trim,
                (unsigned long long)completion.vl, completion.scalar_valid,
                (unsigned long long)completion.scalar);
  if (verbose && commit_now_)
    std::printf("%8llu commit rob %u\n", (unsigned long long)cycle_, records_.front().rob);
  bool kill_now = inject.has_value() && !in_reset_;
  Injection kill = kill_now ? *inject : Injection{};
  if (!in_reset_) note_host_cycle(completion, kill_now, kill);
  directed_cycle.reset();

  if (on_sample && !in_reset_) on_sample();

  axi_update();
  mmu_update();

  top_->clk_i = 1;
  top_->eval();

  if (in_reset_) return;

  // The completion first, so a commit can take it in its own cycle. A commit
  // applies before a kill of the same cycle, and the instruction dispatched
  // in a kill cycle survives the kill.
  int64_t reported_seq = completed ? on_completion(completion) : -1;
  bool    flushed      = commit_now_ && commit_oldest();

  if (kill_now) {
    if (verbose)
      std::printf("%8llu kill%s tag %u\n", (unsigned long long)cycle_, kill.kill_all ? " all" : "",
                  kill.tag);
    inject.reset();
    last_kill_cycle = cycle_;
    size_t position = records_.size();
    bool   found    = false;
    if (kill.kill_all) {
      position = 0;
      branches_.clear();
      wrong_path_mode_ = false;
    } else {
      for (size_t k = 0; k < branches_.size(); k++) {
        if (branches_[k].tag != kill.tag) continue;
        found = true;
        if (branches_[k].placed) {
          for (size_t p = 0; p < records_.size(); p++)
            if (records_[p].seq >= branches_[k].open_seq) {
              position = p;
              break;
            }
        }
        branches_.erase(branches_.begin() + long(k), branches_.end());
        wrong_path_mode_ = false;
        break;
      }
      // A tag set directly by a test: discard from its first holder
      if (!found)
        for (size_t p = 0; p < records_.size(); p++)
          if (records_[p].tags & (1u << kill.tag)) {
            position = p;
            break;
          }
    }
    if (position < records_.size()) {
      checker.expect(reported_seq < 0 || uint64_t(reported_seq) < records_[position].seq, cycle_,
                     "completion offered in the cycle of a kill that discards its instruction");
      discard_from(position);
    }
    last_progress_ = cycle_;
  }

  // A dispatch still waiting after a kill-all is withdrawn. One taken in the
  // kill cycle survives, so the host continues after it and the discarded
  // instructions before it are skipped.
  if (kill_now && kill.kill_all && dispatch_pending_ && !pending_wrong_) {
    if (dispatched) {
      next_prog_ = size_t(pending_prog_) + 1;
      kill_all_dispatches++;
    } else {
      dispatch_pending_ = false;
      pending_tags_     = 0;
      withdrawn_++;
    }
  }

  // An instruction dispatched in the cycle of a trap commit is discarded
  // with every other younger one
  if (dispatched && flushed) {
    forced_tags_ = 0;
  } else if (dispatched) {
    Record record;
    record.seq     = next_seq_++;
    record.prog    = pending_prog_;
    record.wrong   = pending_wrong_;
    record.request = pending_request_;
    record.rob     = next_rob_;
    record.tags    = pending_tags_ | forced_tags_;
    next_rob_      = (next_rob_ + 1) % 32;
    for (Branch &branch : branches_)
      if (!branch.placed && (record.tags & (1u << branch.tag))) {
        branch.placed   = true;
        branch.open_seq = record.seq;
      }
    if (first_dispatch_cycle == 0 && record.seq == 0) first_dispatch_cycle = cycle_;
    if (record.prog >= 0) {
      if (dispatch_cycles.size() <= size_t(record.prog)) dispatch_cycles.resize(record.prog + 1);
      dispatch_cycles[record.prog] = cycle_;
    }
    if (verbose)
      std::printf("%8llu dispatch rob %u insn %08x vtype %03llx vl %llu vstart %llu tags %x%s\n",
                  (unsigned long long)cycle_, record.rob, record.request.insn,
                  (unsigned long long)(record.request.vtype.raw & 0x1ff),
                  (unsigned long long)record.request.vl, (unsigned long long)record.request.vstart,
                  record.tags, record.wrong ? " wrong path" : "");
    records_.push_back(record);
    pending_tags_     = 0;
    forced_tags_      = 0;
    dispatch_pending_ = false;
  }
}

void Harness::discard_from(size_t position) {
  // The sequence of ROB indices continues from the oldest discarded entry
  next_rob_ = records_[position].rob;
  size_t resume = next_prog_;
  for (size_t k = position; k < records_.size(); k++)
    if (!records_[k].wrong) {
      resume = size_t(records_[k].prog);
      break;
    }
  next_prog_ = std::min(next_prog_, resume);
  records_.erase(records_.begin() + long(position), records_.end());
}

int64_t Harness::on_completion(const RtlCompletion &completion) {
  last_progress_   = cycle_;
  last_cmpl_cycle  = cycle_;
  Record *target   = nullptr;
  for (Record &record : records_)
    if (!record.reported) {
      target = &record;
      break;
    }
  if (!target) {
    checker.fail(cycle_, "completion with no unreported instruction outstanding");
    return -1;
  }
  checker.expect(completion.rob_idx == target->rob, cycle_,
                 "completion ROB index " + std::to_string(completion.rob_idx) + ", expected " +
                     std::to_string(target->rob));
  check_completion_fields(*target, completion);
  target->reported   = true;
  target->completion = completion;
  target->commit_at  = cycle_ + rng.range(1, std::max(1u, host.commit_max_delay));
  if (!branches_.empty() && (completion.exc || completion.vl_trim || completion.hw_err))
    target->pair = rng.chance(host.pair_events);
  if (target->prog >= 0) {
    if (cmpl_cycles.size() <= size_t(target->prog)) cmpl_cycles.resize(target->prog + 1);
    cmpl_cycles[target->prog] = cycle_;
  }
  return int64_t(target->seq);
}

// Field rules of the completion payload that hold for every instruction,
// wrong-path ones included, before the model has executed it
void Harness::check_completion_fields(const Record &record, const RtlCompletion &seen) {
  const ncv::Request &request = record.request;
  ncv::Decoded decoded = ncv::decode(request.insn, request.vtype, request.frm);
  bool load  = decoded.legal && decoded.kind == ncv::Kind::Load;
  bool store = decoded.legal && decoded.kind == ncv::Kind::Store;
  std::ostringstream what;
  what << "completion of " << hex(request.insn) << " (ROB " << record.rob << ", vl " << request.vl
       << ", vstart " << request.vstart << ") with exc " << seen.exc << " cause " << seen.cause
       << " vstart " << seen.vstart << " hw_err " << seen.hw_err << " trim " << seen.vl_trim
       << " vl " << seen.vl << ": ";
  std::string prefix = what.str();

  // Cause and hw_err
  bool hardware = seen.exc && seen.cause == ncv::CAUSE_HARDWARE_ERROR;
  checker.expect(seen.hw_err == hardware, cycle_, prefix + "hw_err must be set exactly with cause 19");
  if (seen.exc) {
    bool known = seen.cause == ncv::CAUSE_ILLEGAL_INSN || seen.cause == ncv::CAUSE_HARDWARE_ERROR ||
                 seen.cause == ncv::CAUSE_LOAD_ACCESS || seen.cause == ncv::CAUSE_LOAD_PAGE_FAULT ||
                 seen.cause == ncv::CAUSE_STORE_ACCESS || seen.cause == ncv::CAUSE_STORE_PAGE_FAULT;
    checker.expect(known, cycle_, prefix + "cause not in the completion table");
    if (seen.cause == ncv::CAUSE_LOAD_ACCESS || seen.cause == ncv::CAUSE_LOAD_PAGE_FAULT)
      checker.expect(load, cycle_, prefix + "load fault cause on an instruction that is not a load");
    if (seen.cause == ncv::CAUSE_STORE_ACCESS || seen.cause == ncv::CAUSE_STORE_PAGE_FAULT)
      checker.expect(store, cycle_, prefix + "store fault cause on an instruction that is not a store");
  }

  // vstart: 0 without an exception, for cause 2 and for a hardware error
  // outside memory, otherwise an element the access reached
  if (!seen.exc || seen.cause == ncv::CAUSE_ILLEGAL_INSN || (hardware && !load && !store))
    checker.expect(seen.vstart == 0, cycle_, prefix + "vstart must be 0");
  else if (load || store)
    checker.expect(seen.vstart >= request.vstart, cycle_,
                   prefix + "faulting element below the dispatched vstart");

  // A trim is no trap and belongs only to fault-only-first loads
  if (seen.vl_trim) {
    checker.expect(!seen.exc && !seen.hw_err, cycle_, prefix + "trimmed vl together with a trap");
    checker.expect(load && decoded.ff, cycle_, prefix + "trimmed vl on an instruction that is not a fault-only-first load");
    checker.expect(seen.vl > 0 && seen.vl < request.vl, cycle_,
                   prefix + "trimmed vl outside 1 to vl - 1");
  }
}

void Harness::compare_completion(const Record &record, const ncv::Completion &expected,
                                 bool hw_expected) {
  const RtlCompletion &seen = record.completion;
  std::ostringstream   what;
  what << "instruction " << hex(record.request.insn) << " (program index " << record.prog
       << ", vl " << record.request.vl << ", vstart " << record.request.vstart << ", vtype "
       << hex(record.request.vtype.raw) << "): ";
  std::string prefix = what.str();

  if (!expected.modeled) {
    checker.fail(cycle_, prefix + "not modeled, " + expected.reason);
    return;
  }
  checker.expect(seen.exc == expected.exception, cycle_,
                 prefix + "exception " + std::to_string(seen.exc) + ", expected " +
                     std::to_string(expected.exception) + " " + expected.reason);
  if (seen.exc && expected.exception) {
    checker.expect(seen.cause == expected.cause, cycle_,
                   prefix + "cause " + std::to_string(seen.cause) + ", expected " +
                       std::to_string(expected.cause));
    checker.expect(seen.vstart == expected.vstart, cycle_,
                   prefix + "vstart " + std::to_string(seen.vstart) + ", expected " +
                       std::to_string(expected.vstart));
  } else if (!seen.exc) {
    checker.expect(seen.vstart == 0, cycle_, prefix + "vstart not 0 without exception");
  }
  checker.expect(seen.vl_trim == expected.vl_trimmed, cycle_, prefix + "vl trim mismatch");
  if (seen.vl_trim && expected.vl_trimmed)
    checker.expect(seen.vl == expected.vl, cycle_,
                   prefix + "trimmed vl " + std::to_string(seen.vl) + ", expected " +
                       std::to_string(expected.vl));
  checker.expect(seen.fflags == expected.fflags, cycle_,
                 prefix + "fflags " + hex(seen.fflags) + ", expected " + hex(expected.fflags));
  checker.expect(seen.vxsat == expected.vxsat, cycle_,
                 prefix + "vxsat " + std::to_string(seen.vxsat) + ", expected " +
                     std::to_string(expected.vxsat));
  checker.expect(seen.hw_err == hw_expected, cycle_,
                 prefix + "hw_err " + std::to_string(seen.hw_err) + ", expected " +
                     std::to_string(hw_expected));
  checker.expect(seen.scalar_valid == expected.has_scalar, cycle_, prefix + "scalar_valid mismatch");
  if (seen.scalar_valid && expected.has_scalar)
    checker.expect(seen.scalar == expected.scalar, cycle_,
                   prefix + "scalar " + hex(seen.scalar) + ", expected " + hex(expected.scalar));
}

bool Harness::commit_oldest() {
  if (records_.empty() || !records_.front().reported) {
    checker.fail(cycle_, "host committed with nothing reported");
    return false;
  }
  Record record = records_.front();
  records_.pop_front();
  last_progress_ = cycle_;
  committed_++;

  ncv::Decoded decoded = ncv::decode(record.request.insn, record.request.vtype, record.request.frm);
  current_seq_         = record.seq;
  current_unordered_   = decoded.kind == ncv::Kind::Store && (decoded.mop == 1 || decoded.mop == 2);
  uint64_t segment_end = record.request.rs1 + decoded.nf * decoded.eew / 8 - 1;
  current_merged_      = decoded.kind == ncv::Kind::Store && decoded.mop == 2 &&
                    ((record.request.insn >> 20) & 31) == 0 &&
                    record.request.rs1 / kBeat == segment_end / kBeat;
  auto poisoned = record.prog >= 0 ? hw_error_at.find(size_t(record.prog)) : hw_error_at.end();
  if (poisoned != hw_error_at.end()) {
    model.inject_fault_element = int64_t(poisoned->second);
    model.inject_fault_cause   = ncv::CAUSE_HARDWARE_ERROR;
    model.inject_fault_data    = hw_error_data.count(size_t(record.prog)) > 0;
  }
  ncv::Completion expected = model.execute(record.request, model_memory);
  bool hw_expected = record.prog >= 0 && hw_error_expected.count(size_t(record.prog));

  // Forms of the committed program accesses
  std::string form = access_form(decoded);
  if (record.prog >= 0 && decoded.legal && !form.empty()) forms_executed[form]++;

  if (poisoned != hw_error_at.end()) {
    // An address fault at the element of a poisoned data word is reported
    // in place of the hardware error, so hw_err follows the model's cause
    compare_completion(record, expected,
                       expected.exception && expected.cause == ncv::CAUSE_HARDWARE_ERROR);
  } else if (hw_expected) {
    const RtlCompletion &seen = record.completion;
    checker.expect(seen.exc && seen.hw_err && seen.cause == ncv::CAUSE_HARDWARE_ERROR, cycle_,
                   "program index " + std::to_string(record.prog) + ": exc " +
                       std::to_string(seen.exc) + " hw_err " + std::to_string(seen.hw_err) +
                       " cause " + std::to_string(seen.cause) + ", expected a hardware error");
    expected = ncv::Completion();
    expected.exception = true;
    expected.cause     = ncv::CAUSE_HARDWARE_ERROR;
  } else {
    compare_completion(record, expected);
  }
  if (record.prog >= 0 && (expected.exception || expected.vl_trimmed))
    traps.push_back({size_t(record.prog), expected.exception ? expected.cause : 0u,
                     expected.exception ? expected.vstart : expected.vl});
  if (record.prog >= 0) {
    restart_vstart_.erase(size_t(record.prog));
    if (after_commit && !expected.exception) after_commit(size_t(record.prog), expected);
  }

  // A completion with an exception, hardware error or trimmed vl discards
  // every younger instruction
  const RtlCompletion &seen = record.completion;
  if (seen.exc || seen.vl_trim || seen.hw_err) {
    // The host redirects after the flush: a dispatch still waiting for ready
    // is withdrawn, as a core drops the instruction in its own dispatch stage
    next_rob_ = (record.rob + 1) % 32;
    records_.clear();
    dispatch_pending_ = false;
    branches_.clear();
    wrong_path_mode_ = false;
    pending_tags_    = 0;
    handle_trap(record, expected);
    return true;
  }
  return false;
}

// Trap handler of the host: fixes the fault and restarts from vstart
void Harness::handle_trap(const Record &record, const ncv::Completion &expected) {
  if (record.prog < 0) return;
  size_t prog = size_t(record.prog);
  if (!expected.exception || expected.cause == ncv::CAUSE_ILLEGAL_INSN ||
      expected.cause == ncv::CAUSE_HARDWARE_ERROR || expected.vl_trimmed ||
      no_restart.count(prog)) {
    next_prog_ = prog + 1;
    return;
  }
  uint64_t vaddr = model_memory.last_fault_vaddr;
  PageEntry *entry = pages.lookup_mut(vaddr);
  if (!entry) {
    // The physical address has 56 bits, so a page above that is mapped onto
    // its low 56 bits instead of onto itself.
    const uint64_t page = vaddr & ~0xfffull;
    pages.map(page, page & ((1ull << 56) - 1), 4096, PAGE_4K);
  } else {
    entry->fault = 0;
    entry->read  = true;
    entry->write = true;
  }
  uint64_t paddr = 0;
  if (!pages.translate(vaddr, false, paddr)) {
    phys.read_error_blocks.erase(paddr & ~31ull);
    for (uint64_t block = paddr & ~127ull; block < (paddr & ~127ull) + 128; block += 32)
      phys.lost_blocks.erase(block);
  }
  restart_vstart_[prog] = expected.vstart;
  next_prog_            = prog;
}

void Harness::open_branch(unsigned tag, bool mispredict, unsigned wrong_count) {
  Branch branch;
  branch.tag         = tag;
  branch.mispredict  = mispredict;
  branch.event_cycle = UINT64_MAX;
  branch.resume_prog = next_prog_;
  branches_.push_back(branch);
  pending_tags_ |= 1u << tag;
  if (mispredict) {
    wrong_path_mode_ = true;
    wrong_left_      = wrong_count;
  }
}

void Harness::fire_branch_events() {
  for (Branch &branch : branches_) branch.event_cycle = cycle_;
}

// Names the commit, resolve and kill of this cycle before they apply
void Harness::note_host_cycle(const RtlCompletion &completion, bool kill_now, const Injection &kill) {
  std::vector<std::string> parts;
  if (commit_now_ && !records_.empty()) {
    const Record        &oldest = records_.front();
    const RtlCompletion &seen   = oldest.reported ? oldest.completion : completion;
    bool trap   = seen.exc || seen.vl_trim || seen.hw_err;
    bool opener = resolving_ && resolved_seq_ == oldest.seq;
    parts.push_back(std::string(trap ? "trap commit" : "commit") + (opener ? " of the opener" : ""));
  }
  if (resolving_) {
    bool inside = false;
    for (const Branch &branch : branches_)
      if (kill_now && !kill.kill_all && branch.tag == kill.tag && branch.placed &&
          resolved_seq_ != UINT64_MAX && resolved_seq_ > branch.open_seq)
        inside = true;
    parts.push_back(inside ? "resolve inside the kill" : "resolve");
  }
  if (kill_now) parts.push_back(kill.kill_all ? "kill-all" : "kill");

  last_host_cycle.clear();
  for (const std::string &part : parts)
    last_host_cycle += (last_host_cycle.empty() ? "" : " + ") + part;
  if (parts.size() >= 2) host_cycles[last_host_cycle]++;
}

void Harness::print_host_cycles() const {
  for (auto &entry : host_cycles)
    std::printf("host cycle %5u %s\n", entry.second, entry.first.c_str());
}

bool Harness::dispatch_idle() const {
  bool more = wrong_path_mode_ ? (wrong_left_ > 0 && wrong_path) : next_prog_ < program.size();
  return !dispatch_pending_ && !more;
}

bool Harness::oldest_reported() const { return !records_.empty() && records_.front().reported; }

bool Harness::program_done() const {
  return next_prog_ >= program.size() && records_.empty() && !dispatch_pending_;
}

bool Harness::ras_irq() const { return top_->ras_irq_o; }

void Harness::expect_forms_executed(const std::vector<std::string> &forms) {
  for (const std::string &form : forms)
    checker.expect(forms_executed.count(form) != 0, cycle_, "no " + form + " was executed");
  for (auto &entry : forms_executed)
    std::printf("executed %4u %s\n", entry.second, entry.first.c_str());
}

void Harness::expect_block_unwritten(uint64_t paddr) {
  uint64_t block = paddr & ~uint64_t(kBeat - 1);
  for (uint64_t byte = block; byte < block + kBeat; byte++) {
    auto it = pending_bytes_.find(byte);
    if (it == pending_bytes_.end()) continue;
    auto &queue = it->second;
    for (auto entry = queue.begin(); entry != queue.end();) {
      if (entry->seq != current_seq_) {
        ++entry;
        continue;
      }
      entry = queue.erase(entry);
      pending_byte_count_--;
    }
    if (queue.empty()) {
      pending_bytes_.erase(it);
      model_memory.bytes[byte] = phys.read8(byte);
    } else {
      model_memory.bytes[byte] = queue.back().value;
    }
  }
}

int Harness::rob_of(size_t prog) const {
  for (const Record &record : records_)
    if (record.prog == int(prog)) return int(record.rob);
  return -1;
}

// A write whose B response is withheld does not count as outstanding
bool Harness::idle() const {
  return reads_.empty() && writes_.size() == withheld_writes() && w_beats_.empty() &&
         mmu_txns_.empty();
}

bool Harness::mem_idle() const { return top_->mem_idle_o; }

unsigned Harness::withheld_writes() const {
  std::set<unsigned> stuck;
  unsigned           count = 0;
  for (auto &txn : writes_) {
    if (txn->lost || txn->held) stuck.insert(txn->id);
    if (stuck.count(txn->id)) count++;
  }
  return count;
}

void Harness::release_lost_writes() {
  for (auto &txn : writes_)
    if (txn->lost) {
      txn->lost    = false;
      txn->b_cycle = cycle_;
    }
}

// A B response already offered stays valid, as AXI requires
void Harness::hold_b(unsigned id) {
  held_b_ids_.insert(id);
  bool first = true;
  for (auto &txn : writes_) {
    if (txn->id != id) continue;
    bool offered = first && b_active_ && b_id_ == id;
    if (!offered && !txn->released) txn->held = true;
    first = false;
  }
}

unsigned Harness::release_b(unsigned id, unsigned count) {
  unsigned released = 0;
  for (auto &txn : writes_) {
    if (released == count) break;
    if (txn->id != id || !txn->held) continue;
    txn->held     = false;
    txn->released = true;
    released++;
  }
  return released;
}

void Harness::open_b(unsigned id) {
  held_b_ids_.erase(id);
  for (auto &txn : writes_)
    if (txn->id == id) txn->held = false;
}

unsigned Harness::held_b(unsigned id) const {
  unsigned count = 0;
  for (auto &txn : writes_) count += txn->id == id && txn->held;
  return count;
}

void Harness::release_lost_reads() {
  for (auto &entry : reads_) {
    ReadTxn &txn = *entry.second;
    if (!txn.lost) continue;
    txn.lost        = false;
    txn.released    = true;
    txn.ready_cycle = cycle_;
  }
}

// ----------------------------------------------------------------------------
// AXI memory model
// ----------------------------------------------------------------------------

void Harness::axi_drive() {
  bool fixed = axi.fixed;
  aw_ready_  = !in_reset_ && (fixed || rng.chance(axi.aw_ready));
  w_ready_   = !in_reset_ && (fixed || rng.chance(axi.w_ready));
  if (axi.w_after_aw) {
    size_t open_beats = 0;
    for (auto &txn : writes_) open_beats += txn->len + 1 - std::min(txn->received, txn->len + 1);
    if (open_beats <= w_beats_.size()) w_ready_ = false;
  }

  // Strict address before data
  w_held_  = false;
  aw_held_ = false;
  if (axi.w_hold) {
    const WriteTxn *next = nullptr;
    for (auto &txn : writes_)
      if (txn->received <= txn->len) {
        next = txn.get();
        break;
      }
    w_held_  = w_ready_ && (!next || cycle_ < next->w_open);
    aw_held_ = aw_ready_ && cycle_ < aw_hold_until_;
    if (w_held_) w_ready_ = false;
    if (aw_held_) aw_ready_ = false;
  }
  ar_ready_  = !in_reset_ && (fixed || rng.chance(axi.ar_ready));
  if (hold_ar_ready) ar_ready_ = false;
  if (hold_aw_ready) aw_ready_ = false;
  top_->aw_ready_i = aw_ready_;
  top_->w_ready_i  = w_ready_;
  top_->ar_ready_i = ar_ready_;

  // Read data: a beat offered stays until it is taken. A read answered by
  // release_lost_reads() goes first and keeps the channel until its last
  // beat, the one with beats sent first, then the lowest ARID.
  if (!r_active_) {
    const ReadTxn *late = nullptr;
    for (auto &entry : reads_) {
      const ReadTxn &txn = *entry.second;
      if (!txn.released || txn.ready_cycle > cycle_) continue;
      if (!late || (txn.sent > 0 && late->sent == 0)) late = &txn;
    }
    if (late) {
      r_active_ = true;
      r_id_     = late->id;
    }
  }
  if (!r_active_ && !reads_.empty() && (fixed || !rng.chance(axi.r_gap))) {
    std::vector<unsigned> ready;
    uint64_t              oldest = UINT64_MAX;
    unsigned              oldest_id = 0;
    for (auto &entry : reads_) {
      ReadTxn &txn = *entry.second;
      if (txn.lost || txn.ready_cycle > cycle_) continue;
      ready.push_back(txn.id);
      if (txn.ready_cycle < oldest) {
        oldest    = txn.ready_cycle;
        oldest_id = txn.id;
      }
    }
    if (!ready.empty()) {
      r_active_ = true;
      r_id_     = (axi.reorder && !fixed) ? ready[rng.below(ready.size())] : oldest_id;
    }
  }
  top_->r_valid_i = r_active_;
  if (r_active_) {
    ReadTxn &txn      = *reads_[r_id_];
    uint64_t beat     = (txn.addr & ~uint64_t(kBeat - 1)) + uint64_t(kBeat) * txn.sent;
    top_->r_id_i      = txn.id;
    top_->r_last_i    = txn.sent == txn.len;
    auto error        = phys.read_error_blocks.find(beat);
    top_->r_resp_i    = error == phys.read_error_blocks.end() ? 0 : error->second;
    for (unsigned word = 0; word < 8; word++) {
      uint32_t value = 0;
      for (unsigned k = 0; k < 4; k++) value |= uint32_t(phys.read8(beat + 4 * word + k)) << (8 * k);
      top_->r_data_i[word] = value;
    }
  }

  // Write responses, in order per ID. One let go by release_b() goes first
  // and waits for no latency.
  if (!b_active_) {
    std::set<unsigned> seen_ids;
    for (auto &txn : writes_) {
      if (seen_ids.count(txn->id)) continue;
      seen_ids.insert(txn->id);
      if (txn->released && txn->received > txn->len && !txn->lost) {
        b_active_ = true;
        b_id_     = txn->id;
        b_resp_   = txn->error;
        break;
      }
    }
  }
  if (!b_active_ && (fixed || !rng.chance(axi.b_gap))) {
    std::set<unsigned> seen_ids;
    for (auto &txn : writes_) {
      if (seen_ids.count(txn->id)) continue;
      seen_ids.insert(txn->id);
      if (txn->received > txn->len && !txn->lost && !txn->held && txn->b_cycle <= cycle_) {
        b_active_ = true;
        b_id_     = txn->id;
        b_resp_   = txn->error;
        break;
      }
    }
  }
  top_->b_valid_i = b_active_;
  top_->b_id_i    = b_id_;
  top_->b_resp_i  = b_resp_;
}

// ----------------------------------------------------------------------------
// Held reads
// ----------------------------------------------------------------------------

size_t Harness::hold_read(const ReadHold &rule) {
  read_holds.push_back(rule);
  return read_holds.size() - 1;
}

// The data is offered from the next cycle on, behind any read answered
// earlier, so the bursts keep their beat order and RLAST
void Harness::release_read(size_t rule) {
  read_holds[rule].released = true;
  for (auto &entry : reads_) {
    ReadTxn &txn = *entry.second;
    if (txn.hold != int(rule)) continue;
    if (txn.pause_at && txn.sent < txn.pause_at) {
      txn.resume                    = cycle_;
      read_holds[rule].answer_cycle = cycle_;
    } else if (txn.ready_cycle > cycle_) {
      txn.ready_cycle               = cycle_;
      read_holds[rule].answer_cycle = cycle_;
    }
  }
}

unsigned Harness::reads_held() const {
  unsigned count = 0;
  for (auto &entry : reads_)
    if (entry.second->hold >= 0 && entry.second->ready_cycle > cycle_) count++;
  return count;
}

void Harness::apply_read_holds(ReadTxn &txn) {
  uint64_t first = txn.addr & ~uint64_t(kBeat - 1);
  uint64_t last  = first + uint64_t(kBeat) * (txn.len + 1) - 1;
  for (size_t k = 0; k < read_holds.size(); k++) {
    ReadHold &rule = read_holds[k];
    bool covers = rule.paddr ? *rule.paddr <= last && *rule.paddr + rule.bytes > first : true;
    bool on_id  = rule.arid ? *rule.arid == txn.id : true;
    if (rule.released || !covers || !on_id || (!rule.paddr && !rule.arid)) continue;
    rule.matched++;
    if (rule.occurrence != 0 && rule.matched != rule.occurrence) continue;
    rule.taken++;
    rule.id       = txn.id;
    rule.addr     = txn.addr;
    rule.len      = txn.len;
    rule.ar_cycle = cycle_;
    txn.hold      = int(k);
    uint64_t held = UINT64_MAX;
    if (rule.release_cycle) held = std::max(rule.release_cycle, cycle_ + 1);
    else if (rule.delay) held = cycle_ + rule.delay;
    if (held != UINT64_MAX) rule.answer_cycle = held;

    // A paused burst sends its first beats at the normal latency
    if (rule.after_beats && rule.after_beats <= txn.len) {
      txn.pause_at = rule.after_beats;
      txn.resume   = held;
    } else {
      txn.ready_cycle = held;
    }
    return;
  }
}

void Harness::apply_write_beat(uint64_t address, const uint8_t *data, const uint8_t *strobe,
                               std::vector<std::pair<uint64_t, uint8_t>> *deferred) {
  for (unsigned k = 0; k < kBeat; k++) {
    if (!strobe[k]) continue;
    uint64_t paddr = address + k;
    auto     it    = pending_bytes_.find(paddr);
    if (it == pending_bytes_.end() || it->second.empty()) {
      checker.fail(cycle_, "AXI write to " + hex(paddr) +
                               " that no committed store has pending (uncommitted or killed store)");
      continue;
    }
    auto &queue     = it->second;
    bool  matched   = false;
    bool  unordered = queue.front().unordered;
    auto  accepts   = [&](const PendingByte &entry) {
      return entry.value == data[k] ||
             std::find(entry.merged.begin(), entry.merged.end(), data[k]) != entry.merged.end();
    };
    if (accepts(queue.front())) {
      queue.pop_front();
      matched = true;
    } else if (queue.front().unordered) {
      uint64_t seq = queue.front().seq;
      for (auto entry = queue.begin(); entry != queue.end() && entry->seq == seq; ++entry)
        if (accepts(*entry)) {
          queue.erase(entry);
          matched = true;
          break;
        }
    }

    // Elements of a strided or unordered indexed store that write one byte
    // may land in any order. The last one the unit writes is the expected
    // value, unless a later store writes the byte again.
    if (matched && unordered && queue.empty()) model_memory.bytes[paddr] = data[k];
    if (!matched) {
      checker.fail(cycle_, "AXI write to " + hex(paddr) + " with " + hex(data[k]) +
                               ", the oldest committed store writes " + hex(queue.front().value));
      queue.pop_front();
    }
    pending_byte_count_--;
    if (queue.empty()) pending_bytes_.erase(it);
    if (phys.write_error_blocks.count(paddr & ~31ull)) continue;
    if (deferred) deferred->push_back({paddr, data[k]});
    else phys.write8(paddr, data[k]);
  }
}

void Harness::axi_update() {
  unsigned latency = axi.fixed ? axi.fixed_latency
                               : unsigned(rng.range(axi.min_latency, axi.max_latency));

  // Read address
  if (top_->ar_valid_o && ar_ready_) {
    ar_count++;
    auto     txn = std::make_unique<ReadTxn>();
    txn->id      = top_->ar_id_o;
    txn->addr    = top_->ar_addr_o;
    txn->len     = top_->ar_len_o;
    txn->ready_cycle = cycle_ + latency;
    if (read_latency) txn->ready_cycle = cycle_ + read_latency(txn->id, txn->addr, txn->len);
    if (axi.read_spread) {
      uint64_t drawn   = rng.range(axi.read_spread->first, axi.read_spread->second);
      txn->ready_cycle = cycle_ + drawn;
      spread_low       = std::min(spread_low, drawn);
      spread_high      = std::max(spread_high, drawn);
    }
    if (on_read_address) on_read_address(txn->id, txn->addr, txn->len);
    uint64_t start = txn->addr & ~uint64_t(kBeat - 1);
    uint64_t end   = start + uint64_t(kBeat) * (txn->len + 1) - 1;
    checker.expect(txn->id < kReadIds, cycle_, "ARID " + std::to_string(txn->id) + " above 47");
    checker.expect(!reads_.count(txn->id), cycle_, "ARID " + std::to_string(txn->id) + " reused while busy");
    checker.expect(top_->ar_size_o == 5 && top_->ar_burst_o == 1 && top_->ar_attr_o == 0, cycle_,
                   "AR size, burst or attributes");
    checker.expect(txn->len <= 3 && (start >> 7) == (end >> 7), cycle_,
                   "AR burst " + hex(txn->addr) + " len " + std::to_string(txn->len) +
                       " crosses 128 bytes");
    for (uint64_t block = start; block <= end; block += kBeat)
      if (phys.lost_blocks.count(block)) txn->lost = true;

    // A lost response loses the whole burst, so every block of it faults
    if (txn->lost)
      for (uint64_t block = start; block <= end; block += kBeat) phys.lost_blocks.insert(block);
    if (txn->lost && axi.lost_release) {
      txn->lost        = false;
      txn->ready_cycle = cycle_ + axi.lost_release;
    }
    apply_read_holds(*txn);
    reads_[txn->id] = std::move(txn);
    reads_peak      = std::max(reads_peak, unsigned(reads_.size()));
  }

  // Read data
  if (on_ar_channel)
    on_ar_channel(top_->ar_valid_o, ar_ready_, top_->ar_id_o, top_->ar_addr_o, top_->ar_len_o);
  if (on_r_channel) on_r_channel(top_->r_valid_i, top_->r_ready_o, top_->r_id_i, top_->r_last_i);
  if (r_active_ && top_->r_ready_o) {
    ReadTxn &txn = *reads_[r_id_];
    txn.sent++;
    r_beats++;
    last_r_cycle = cycle_;
    if (on_read_beat)
      on_read_beat(txn.id, (txn.addr & ~uint64_t(kBeat - 1)) + uint64_t(kBeat) * (txn.sent - 1),
                   txn.sent > txn.len);
    if (txn.sent > txn.len && txn.hold >= 0) {
      read_holds[size_t(txn.hold)].rlast_cycle = cycle_;
      read_holds[size_t(txn.hold)].answered++;
    }
    if (txn.pause_at && txn.sent == txn.pause_at)
      txn.ready_cycle = std::max(txn.ready_cycle, txn.resume);
    if (txn.sent > txn.len) reads_.erase(r_id_);
    r_active_ = false;
  }

  // Write address and data
  if (on_aw_channel)
    on_aw_channel(top_->aw_valid_o, aw_ready_, top_->aw_id_o, top_->aw_addr_o, top_->aw_len_o);
  if (top_->w_valid_o && w_held_) w_held_cycles++;
  if (top_->aw_valid_o && aw_held_) aw_held_cycles++;
  if (top_->aw_valid_o && aw_ready_) {
    aw_count++;
    auto txn      = std::make_unique<WriteTxn>();
    txn->id       = top_->aw_id_o;
    txn->addr     = top_->aw_addr_o;
    txn->len      = top_->aw_len_o;
    txn->aw_cycle = cycle_;
    if (axi.w_hold) {
      txn->w_open    = cycle_ + 1 + rng.range(0, *axi.w_hold);
      aw_hold_until_ = cycle_ + 1 + rng.range(0, *axi.w_hold);
    }
    if (verbose)
      std::printf("%8llu AW id %u addr %llx len %u\n", (unsigned long long)cycle_, txn->id,
                  (unsigned long long)txn->addr, txn->len);
    uint64_t start = txn->addr & ~uint64_t(kBeat - 1);
    uint64_t end   = start + uint64_t(kBeat) * (txn->len + 1) - 1;
    checker.expect(txn->id < kWriteIds, cycle_, "AWID above 15");
    checker.expect(top_->aw_size_o == 5 && top_->aw_burst_o == 1 && top_->aw_attr_o == 0, cycle_,
                   "AW size, burst or attributes");
    checker.expect(txn->len <= 3 && (start >> 7) == (end >> 7), cycle_, "AW burst crosses 128 bytes");

    // A lost B response holds every later response on its ID, as a stuck
    // target would
    for (uint64_t block = start; block <= end; block += kBeat)
      if (phys.lost_write_blocks.erase(block)) txn->lost = true;
    if (verbose && txn->lost)
      std::printf("%8llu AW id %u: B response withheld\n", (unsigned long long)cycle_, txn->id);
    for (uint64_t block = start; block <= end; block += kBeat)
      if (hold_b_blocks.erase(block)) held_b_ids_.insert(txn->id);
    if (on_write_address) on_write_address(txn->id, txn->addr, txn->len);
    txn->held = held_b_ids_.count(txn->id) != 0;
    writes_.push_back(std::move(txn));
  }
  if (top_->w_valid_o && w_ready_) {
    std::vector<uint8_t> beat(2 * kBeat + 1);
    for (unsigned word = 0; word < 8; word++)
      for (unsigned k = 0; k < 4; k++) beat[4 * word + k] = uint8_t(top_->w_data_o[word] >> (8 * k));
    for (unsigned k = 0; k < kBeat; k++) beat[kBeat + k] = (top_->w_strb_o >> k) & 1;
    beat[2 * kBeat] = top_->w_last_o;
    if (verbose)
      std::printf("%8llu W strb %08x last %d\n", (unsigned long long)cycle_, unsigned(top_->w_strb_o),
                  int(top_->w_last_o));
    w_beats_.push_back(beat);
    w_beats++;
    last_w_cycle = cycle_;
  }
  while (!w_beats_.empty()) {
    WriteTxn *target = nullptr;
    for (auto &txn : writes_)
      if (txn->received <= txn->len) {
        target = txn.get();
        break;
      }
    if (!target) break;
    std::vector<uint8_t> beat = w_beats_.front();
    w_beats_.pop_front();
    uint64_t address = (target->addr & ~uint64_t(kBeat - 1)) + uint64_t(kBeat) * target->received;
    checker.expect(bool(beat[2 * kBeat]) == (target->received == target->len), cycle_, "WLAST misplaced");
    for (unsigned k = 0; k < kBeat; k++) {
      auto error = phys.write_error_blocks.find((address + k) & ~31ull);
      if (beat[kBeat + k] && error != phys.write_error_blocks.end()) target->error = error->second;
    }
    apply_write_beat(address, beat.data(), beat.data() + kBeat,
                     writes_at_b ? &target->deferred : nullptr);
    target->received++;
    if (target->received > target->len)
      target->b_cycle = axi.fixed ? std::max(cycle_ + 1, target->aw_cycle + axi.fixed_latency)
                                  : cycle_ + latency;
  }

  // Write response
  if (on_b_channel) on_b_channel(top_->b_valid_i, top_->b_ready_o, top_->b_id_i);
  if (b_active_ && top_->b_ready_o) {
    if (verbose)
      std::printf("%8llu B id %u resp %u\n", (unsigned long long)cycle_, b_id_, b_resp_);
    for (auto it = writes_.begin(); it != writes_.end(); ++it)
      if ((*it)->id == b_id_) {
        for (auto &byte : (*it)->deferred) phys.write8(byte.first, byte.second);
        if (on_write_response) on_write_response(b_id_, (*it)->addr, b_resp_);
        writes_.erase(it);
        break;
      }
    b_responses++;
    b_active_ = false;
  }
}

// ----------------------------------------------------------------------------
// MMU model
// ----------------------------------------------------------------------------

void Harness::mmu_drive() {
  mmu_ready_             = !in_reset_ && rng.chance(mmu.req_ready);
  top_->mmu_req_ready_i  = mmu_ready_;
  top_->mmu_rsp_valid_i  = 0;
  top_->tlb_flush_i      = !in_reset_ && mmu.flush_rate > 0 && rng.chance(mmu.flush_rate);
  if (in_reset_) return;

  std::vector<size_t> ready;
  for (size_t k = 0; k < mmu_txns_.size(); k++)
    if (mmu_txns_[k]->ready_cycle <= cycle_) ready.push_back(k);
  if (ready.empty()) return;
  MmuTxn &txn = *mmu_txns_[ready[rng.below(ready.size())]];
  txn.ready_cycle = UINT64_MAX - 1;  // marks the one answered this cycle

  uint64_t         base  = 0;
  const PageEntry *entry = pages.lookup(txn.vpn << 12, &base);
  top_->mmu_rsp_valid_i  = 1;
  top_->mmu_rsp_slot_i   = txn.slot;
  if (!entry) {
    top_->mmu_rsp_ppn_i    = 0;
    top_->mmu_rsp_size_i   = 0;
    top_->mmu_rsp_perm_r_i = 0;
    top_->mmu_rsp_perm_w_i = 0;
    top_->mmu_rsp_fault_i  = 1;
  } else {
    checker.expect((entry->ppn >> 44) == 0, cycle_, "page table entry with a PPN wider than 44 bits");
    top_->mmu_rsp_ppn_i    = entry->ppn;
    top_->mmu_rsp_size_i   = entry->size;
    top_->mmu_rsp_perm_r_i = entry->read;
    top_->mmu_rsp_perm_w_i = entry->write;
    top_->mmu_rsp_fault_i  = entry->fault;
  }
}

void Harness::mmu_update() {
  if (in_reset_) return;
  for (size_t k = 0; k < mmu_txns_.size(); k++)
    if (mmu_txns_[k]->ready_cycle == UINT64_MAX - 1) {
      slot_busy_[mmu_txns_[k]->slot] = false;
      mmu_txns_.erase(mmu_txns_.begin() + long(k));
      break;
    }
  if (top_->mmu_req_valid_o && mmu_ready_) {
    auto txn   = std::make_unique<MmuTxn>();
    txn->slot  = top_->mmu_req_slot_o;
    txn->vpn   = top_->mmu_req_vpn_o;
    txn->store = top_->mmu_req_store_o;
    txn->ready_cycle = cycle_ + rng.range(mmu.min_latency, mmu.max_latency);
    checker.expect(!slot_busy_[txn->slot], cycle_, "MMU request on a busy miss slot");
    slot_busy_[txn->slot] = true;
    mmu_txns_.push_back(std::move(txn));
  }
}

// ----------------------------------------------------------------------------
// APB driver
// ----------------------------------------------------------------------------

uint32_t Harness::apb_read(uint32_t address, bool *slverr) {
  top_->paddr_i   = address;
  top_->pwrite_i  = 0;
  top_->pstrb_i   = 0;
  top_->psel_i    = 1;
  top_->penable_i = 0;
  step();
  top_->penable_i = 1;
  uint32_t data   = 0;
  for (unsigned k = 0; k < 16; k++) {
    top_->clk_i = 0;
    top_->eval();
    if (top_->pready_o) {
      data = top_->prdata_o;
      if (slverr) *slverr = top_->pslverr_o;
      step();
      top_->psel_i    = 0;
      top_->penable_i = 0;
      return data;
    }
    step();
  }
  checker.fail(cycle_, "APB read of " + hex(address) + " never completed");
  top_->psel_i    = 0;
  top_->penable_i = 0;
  return data;
}

void Harness::apb_write(uint32_t address, uint32_t value, bool *slverr) {
  top_->paddr_i   = address;
  top_->pwrite_i  = 1;
  top_->pwdata_i  = value;
  top_->pstrb_i   = 0xf;
  top_->psel_i    = 1;
  top_->penable_i = 0;
  step();
  top_->penable_i = 1;
  for (unsigned k = 0; k < 16; k++) {
    top_->clk_i = 0;
    top_->eval();
    if (top_->pready_o) {
      if (slverr) *slverr = top_->pslverr_o;
      step();
      top_->psel_i    = 0;
      top_->penable_i = 0;
      return;
    }
    step();
  }
  checker.fail(cycle_, "APB write of " + hex(address) + " never completed");
  top_->psel_i    = 0;
  top_->penable_i = 0;
}

// ----------------------------------------------------------------------------
// Whole runs
// ----------------------------------------------------------------------------

void Harness::run_until_done() {
  while (!program_done()) {
    step();
    if (checker.failures > 50) {
      std::printf("stopping after %llu errors\n", (unsigned long long)checker.failures);
      return;
    }
    if (cycle_ - last_progress_ > stall_cycles) {
      checker.fail(cycle_, "watchdog: no completion or commit for " + std::to_string(stall_cycles) +
                               " cycles (committed " + std::to_string(committed_) + " of " +
                               std::to_string(program.size()) + ")");
      return;
    }
    if (cycle_ > max_cycles) {
      checker.fail(cycle_, "watchdog: cycle limit reached");
      return;
    }
  }
}

void Harness::final_checks() {
  // Drain the committed stores
  uint64_t start = cycle_;
  while (!(top_->mem_idle_o && idle() && pending_byte_count_ == 0)) {
    step();
    if (cycle_ - start > stall_cycles) {
      uint64_t first = UINT64_MAX;
      for (auto &entry : pending_bytes_) first = std::min(first, entry.first);
      checker.fail(cycle_, "watchdog: memory never idle after the program (" +
                               std::to_string(pending_byte_count_) +
                               " committed bytes unwritten, lowest at " + hex(first) + ")");
      return;
    }
  }

  // Bus memory against the model's memory
  std::set<uint64_t> addresses;
  for (auto &entry : phys.contents()) addresses.insert(entry.first);
  for (auto &entry : model_memory.bytes) addresses.insert(entry.first);
  unsigned mismatches = 0;
  for (uint64_t paddr : addresses) {
    if (phys.write_error_blocks.count(paddr & ~31ull)) continue;
    auto    it       = model_memory.bytes.find(paddr);
    uint8_t expected = it == model_memory.bytes.end() ? 0 : it->second;
    if (phys.read8(paddr) != expected) {
      if (mismatches++ < 8)
        checker.fail(cycle_, "memory " + hex(paddr) + " holds " + hex(phys.read8(paddr)) +
                                 ", expected " + hex(expected));
    }
  }
  checker.expect(mismatches == 0, cycle_, std::to_string(mismatches) + " memory bytes differ");
  checker.expect(!top_->ras_irq_o, cycle_, "RAS interrupt raised with no error injected");
}

bool Harness::run() {
  reset(8, true);
  checker.expect(wait_ready(200), cycle_, "dispatch ready after reset");
  run_until_done();
  if (!checker.failed()) final_checks();
  return !checker.failed();
}

}  // namespace tb
