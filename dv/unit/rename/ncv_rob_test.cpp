// ============================================================================
// ncv_rob_test.cpp
// Random reporting, commit, kill and flush against a model
// ============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vncv_rob_tb.h"
#include "verilated.h"

namespace {

constexpr int kRobEntries = 32;
constexpr int kCheckpoints = 4;
constexpr int kStatusPorts = 6;
constexpr int kBanks = 4;
constexpr unsigned kIdMask = 0x3f;
constexpr unsigned kCauseIllegal = 2;
constexpr unsigned kCauseHwError = 19;

bool rob_older(unsigned a, unsigned b) {
  return (((a & 0x1f) < (b & 0x1f)) != (((a >> 5) & 1) != ((b >> 5) & 1)));
}

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------
// Entries in program order. An entry is done when it completed at
// allocation, or when its status event and, for a vector write, its last
// write-back have both arrived. Reporting is in order and stops behind an
// exception, hardware error or trimmed vl until that entry leaves.

struct Entry {
  unsigned id = 0;
  bool complete = false;
  bool vd_write = false;
  bool is_store = false;
  bool status_seen = false;
  bool wb_seen = false;
  bool exc = false;
  unsigned cause = 0;
  unsigned exc_elem = 0;
  bool vl_trim = false;
  unsigned trim_vl = 0;
  unsigned fflags = 0;
  bool vxsat = false;
  bool scalar_valid = false;
  uint64_t scalar = 0;
  unsigned vd_base = 0;
  unsigned vd_nregs = 0;
  uint64_t vd_new = 0;
  uint64_t vd_old = 0;

  bool done() const { return complete || (status_seen && (!vd_write || wb_seen)); }
  bool stops() const { return exc || vl_trim; }
};

struct Ckpt {
  bool valid = false;
  unsigned id = 0;
};

struct Stats {
  uint64_t allocs = 0, reports = 0, commits = 0, traps = 0, trims = 0, hw_errors = 0;
  uint64_t tag_kills = 0, kill_alls = 0, stale_kills = 0, late_events = 0, blocked = 0;
  uint64_t resolves = 0, opener_commits = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, uint64_t cycles) : rng_(seed), cycles_(cycles) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    dut_ = std::make_unique<Vncv_rob_tb>(context_.get());
  }

  int run() {
    reset();
    for (uint64_t cycle = 0; cycle < cycles_; cycle++) {
      cycle_ = cycle;
      if (cycle > 0 && cycle % 50000 == 0) reset();
      if (!tick()) return 1;
    }
    std::printf("allocs %llu, reports %llu (blocked cycles %llu), commits %llu, trap flushes %llu, trims %llu, "
                "hardware errors %llu\n",
                ull(stats_.allocs), ull(stats_.reports), ull(stats_.blocked), ull(stats_.commits),
                ull(stats_.traps), ull(stats_.trims), ull(stats_.hw_errors));
    std::printf("tag kills %llu, kill-alls %llu, stale tag kills %llu, events in the flush cycle %llu\n",
                ull(stats_.tag_kills), ull(stats_.kill_alls), ull(stats_.stale_kills), ull(stats_.late_events));
    std::printf("resolves %llu, openers committed in their resolve cycle %llu\n", ull(stats_.resolves),
                ull(stats_.opener_commits));
    bool covered = stats_.traps && stats_.trims && stats_.hw_errors && stats_.tag_kills && stats_.kill_alls &&
                   stats_.stale_kills && stats_.late_events && stats_.blocked && stats_.opener_commits;
    if (!covered) {
      std::printf("FAIL: a scenario was never reached\n");
      return 1;
    }
    return 0;
  }

 private:
  static unsigned long long ull(uint64_t value) { return (unsigned long long)value; }
  bool chance(unsigned percent) { return rng_() % 100 < percent; }
  unsigned pick(unsigned limit) { return unsigned(rng_() % limit); }
  uint64_t wide() { return (uint64_t(rng_()) << 32) | rng_(); }

  bool fail(const std::string& what) {
    std::printf("FAIL cycle %llu: %s\n", ull(cycle_), what.c_str());
    return false;
  }

  void clock() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
  }

  void quiet_inputs() {
    dut_->alloc_valid_i = 0;
    dut_->commit_i = 0;
    dut_->kill_valid_i = 0;
    dut_->resolve_valid_i = 0;
    dut_->cmpl_ready_i = 0;
    for (int port = 0; port < kStatusPorts; port++) dut_->status_valid_i[port] = 0;
    for (int bank = 0; bank < kBanks; bank++) dut_->wb_valid_i[bank] = 0;
  }

  void reset() {
    quiet_inputs();
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->eval();
    clock();
    clock();
    dut_->rst_ni = 1;
    dut_->eval();
    rob_.clear();
    head_ = tail_ = 0;
    reported_ = 0;
    for (auto& ckpt : ckpt_) ckpt.valid = false;
    expect_commit_ = Entry();
    expect_commit_valid_ = expect_commit_flush_ = false;
    expect_flush_valid_ = expect_flush_all_ = false;
    expect_flush_id_ = 0;
    hold_alloc_ = 0;
    free_ckpt_after_commit_ = false;
  }

  int index_of(unsigned id) const {
    for (size_t index = 0; index < rob_.size(); index++)
      if (rob_[index].id == id) return int(index);
    return -1;
  }

  // Drops id and every younger entry
  void discard_from(size_t index) {
    rob_.erase(rob_.begin() + long(index), rob_.end());
    if (reported_ > rob_.size()) reported_ = rob_.size();
  }

  bool tick() {
    quiet_inputs();

    // Host kill and the checkpoint table that rename would show
    bool kill_valid = false, kill_all = false;
    unsigned kill_tag = 0;
    unsigned ckpt_valid = 0;
    uint64_t ckpt_ids = 0;
    for (int tag = 0; tag < kCheckpoints; tag++) {
      if (ckpt_[tag].valid) ckpt_valid |= 1u << tag;
      ckpt_ids |= uint64_t(ckpt_[tag].id & kIdMask) << (6 * tag);
    }
    if (chance(2)) {
      kill_valid = true;
      kill_all = chance(25);
      kill_tag = pick(kCheckpoints);
    }

    // Host resolve, often of a tag the oldest entry opened, and never of
    // the tag killed in this cycle
    bool resolve_valid = false;
    unsigned resolve_tag = 0;
    for (int tag = 0; tag < kCheckpoints; tag++)
      if (reported_ > 0 && ckpt_[tag].valid && ckpt_[tag].id == rob_.front().id && chance(30)) {
        resolve_valid = true;
        resolve_tag = unsigned(tag);
      }
    if (!resolve_valid && chance(5)) {
      resolve_valid = true;
      resolve_tag = pick(kCheckpoints);
    }
    if (kill_valid && !kill_all && resolve_tag == kill_tag) resolve_valid = false;

    // Host commit of the oldest reported entry, never an opener whose tag
    // stays open after this cycle, so never one that a kill discards
    bool commit = false;
    bool opener = false;
    if (reported_ > 0 && chance(50)) {
      commit = true;
      for (int tag = 0; tag < kCheckpoints; tag++) {
        if (!ckpt_[tag].valid || ckpt_[tag].id != rob_.front().id) continue;
        opener = true;
        if (!resolve_valid || resolve_tag != unsigned(tag)) commit = false;
      }
    }

    // Allocation, held off in the cycles rename would stall
    bool alloc = rob_.size() < size_t(kRobEntries) && hold_alloc_ == 0 && !kill_valid && chance(60);
    Entry fresh;
    if (alloc) {
      fresh.id = tail_;
      fresh.complete = chance(8);
      fresh.exc = fresh.complete && chance(40);
      fresh.cause = fresh.exc ? kCauseIllegal : 0;
      fresh.scalar_valid = fresh.complete && !fresh.exc && chance(50);
      fresh.scalar = wide();
      fresh.vd_write = !fresh.complete && chance(70);
      fresh.is_store = !fresh.complete && !fresh.vd_write && chance(50);
      fresh.vd_base = pick(32);
      fresh.vd_nregs = fresh.vd_write ? 1 + pick(8) : 0;
      fresh.vd_new = wide() & 0xffffffffffffull;
      fresh.vd_old = wide() & 0xffffffffffffull;
      dut_->alloc_valid_i = 1;
      dut_->alloc_complete_i = fresh.complete;
      dut_->alloc_exc_i = fresh.exc;
      dut_->alloc_cause_i = fresh.cause;
      dut_->alloc_scalar_valid_i = fresh.scalar_valid;
      dut_->alloc_scalar_i = fresh.scalar;
      dut_->alloc_vd_write_i = fresh.vd_write;
      dut_->alloc_is_store_i = fresh.is_store;
      dut_->alloc_vd_base_i = fresh.vd_base;
      dut_->alloc_vd_nregs_i = fresh.vd_write ? fresh.vd_nregs : pick(9);
      dut_->alloc_vd_new_i = fresh.vd_new;
      dut_->alloc_vd_old_i = fresh.vd_old;
    }

    // Status events and write-backs on distinct live entries
    std::array<int, kStatusPorts> status_slot{};
    std::array<bool, kRobEntries> touched{};
    for (int port = 0; port < kStatusPorts; port++) {
      status_slot[port] = -1;
      if (rob_.empty() || !chance(30)) continue;
      int index = int(pick(unsigned(rob_.size())));
      Entry& entry = rob_[size_t(index)];
      if (entry.complete || entry.status_seen || touched[size_t(index)]) continue;
      touched[size_t(index)] = true;
      status_slot[port] = index;
      bool trim = !entry.is_store && chance(3);
      bool exc = !trim && chance(4);
      static const unsigned causes[] = {5, 7, 13, 15, kCauseHwError};
      dut_->status_valid_i[port] = 1;
      dut_->status_rob_id_i[port] = entry.id;
      dut_->status_exc_i[port] = exc;
      dut_->status_cause_i[port] = exc ? causes[pick(5)] : 0;
      dut_->status_exc_elem_i[port] = pick(512);
      dut_->status_vl_trim_i[port] = trim;
      dut_->status_trim_vl_i[port] = 1 + pick(511);
      dut_->status_fflags_i[port] = pick(32);
      dut_->status_vxsat_i[port] = chance(20);
      dut_->status_scalar_valid_i[port] = chance(20);
      dut_->status_scalar_i[port] = wide();
    }
    std::array<int, kBanks> wb_slot{};
    for (int bank = 0; bank < kBanks; bank++) {
      wb_slot[bank] = -1;
      if (rob_.empty() || !chance(40)) continue;
      int index = int(pick(unsigned(rob_.size())));
      const Entry& entry = rob_[size_t(index)];
      if (!entry.vd_write || entry.wb_seen) continue;
      bool last = chance(30);
      dut_->wb_valid_i[bank] = 1;
      dut_->wb_rob_id_i[bank] = entry.id;
      dut_->wb_last_i[bank] = last;
      if (last) wb_slot[bank] = index;
    }

    // Events for entries discarded at the last edge may still arrive in the
    // flush cycle
    if (expect_flush_valid_ && chance(50)) {
      unsigned stray = expect_flush_all_ ? ((head_ + pick(kRobEntries)) & kIdMask)
                                         : ((expect_flush_id_ + pick(4)) & kIdMask);
      if (index_of(stray) < 0) {
        dut_->wb_valid_i[0] = 1;
        dut_->wb_rob_id_i[0] = stray;
        dut_->wb_last_i[0] = 1;
        wb_slot[0] = -1;
        stats_.late_events++;
      }
    }

    dut_->cmpl_ready_i = chance(80);
    dut_->commit_i = commit;
    dut_->kill_valid_i = kill_valid;
    dut_->kill_all_i = kill_all;
    dut_->kill_tag_i = kill_tag;
    dut_->resolve_valid_i = resolve_valid;
    dut_->resolve_tag_i = resolve_tag;
    dut_->ckpt_valid_i = ckpt_valid;
    dut_->ckpt_rob_id_i = uint32_t(ckpt_ids);
    dut_->eval();

    // Registered broadcasts from the previous edge
    if (bool(dut_->commit_valid_o) != expect_commit_valid_) return fail("commit valid");
    if (expect_commit_valid_) {
      if (dut_->commit_rob_id_o != expect_commit_.id) return fail("commit rob id");
      if (bool(dut_->commit_flush_o) != expect_commit_flush_) return fail("commit flush");
      if (bool(dut_->commit_is_store_o) != expect_commit_.is_store) return fail("commit is_store");
      if (dut_->commit_vd_nregs_o != expect_commit_.vd_nregs) return fail("commit vd_nregs");
      if (expect_commit_.vd_nregs != 0) {
        if (dut_->commit_vd_base_o != expect_commit_.vd_base) return fail("commit vd_base");
        if (dut_->commit_vd_new_o != expect_commit_.vd_new) return fail("commit vd_new");
        if (dut_->commit_vd_old_o != expect_commit_.vd_old) return fail("commit vd_old");
      }
    }
    if (bool(dut_->flush_valid_o) != expect_flush_valid_) return fail("flush valid");
    if (expect_flush_valid_) {
      if (bool(dut_->flush_all_o) != expect_flush_all_) return fail("flush all");
      if (!expect_flush_all_ && dut_->flush_rob_id_o != expect_flush_id_) return fail("flush rob id");
    }
    if (dut_->tail_id_o != tail_) return fail("tail id");
    if (bool(dut_->alloc_ready_o) != (rob_.size() < size_t(kRobEntries))) return fail("alloc ready");

    // Completion offer
    bool offer = false;
    if (reported_ < rob_.size()) {
      const Entry& next = rob_[reported_];
      bool blocked = reported_ > 0 && rob_[reported_ - 1].stops();
      bool killed = kill_valid && (kill_all || (ckpt_[kill_tag].valid && !rob_older(next.id, ckpt_[kill_tag].id)));
      offer = next.done() && !blocked && !killed;
      if (next.done() && blocked) stats_.blocked++;
    }
    if (bool(dut_->cmpl_valid_o) != offer) return fail(std::string("cmpl_valid ") + (offer ? "low" : "high"));
    if (offer) {
      const Entry& next = rob_[reported_];
      if (dut_->cmpl_rob_idx_o != (next.id & 0x1f)) return fail("cmpl rob_idx");
      if (bool(dut_->cmpl_exc_o) != next.exc) return fail("cmpl exc");
      if (next.exc && dut_->cmpl_cause_o != next.cause) return fail("cmpl cause");
      if (next.exc && dut_->cmpl_vstart_o != next.exc_elem) return fail("cmpl vstart");
      if (!next.exc && dut_->cmpl_vstart_o != 0) return fail("cmpl vstart not zero");
      if (bool(dut_->cmpl_vl_trim_o) != next.vl_trim) return fail("cmpl vl_trim");
      if (next.vl_trim && dut_->cmpl_vl_o != next.trim_vl) return fail("cmpl vl");
      if (bool(dut_->cmpl_hw_err_o) != (next.exc && next.cause == kCauseHwError)) return fail("cmpl hw_err");
      if (!next.complete) {
        if (dut_->cmpl_fflags_o != next.fflags) return fail("cmpl fflags");
        if (bool(dut_->cmpl_vxsat_o) != next.vxsat) return fail("cmpl vxsat");
      }
      if (bool(dut_->cmpl_scalar_valid_o) != next.scalar_valid) return fail("cmpl scalar_valid");
      if (next.scalar_valid && dut_->cmpl_scalar_o != next.scalar) return fail("cmpl scalar");
    }

    // Model edge: events, allocation, report, commit, then the kill
    for (int port = 0; port < kStatusPorts; port++) {
      if (status_slot[port] < 0) continue;
      Entry& entry = rob_[size_t(status_slot[port])];
      entry.status_seen = true;
      entry.exc = dut_->status_exc_i[port];
      entry.cause = dut_->status_cause_i[port];
      entry.exc_elem = dut_->status_exc_elem_i[port];
      entry.vl_trim = dut_->status_vl_trim_i[port];
      entry.trim_vl = dut_->status_trim_vl_i[port];
      entry.fflags = dut_->status_fflags_i[port];
      entry.vxsat = dut_->status_vxsat_i[port];
      entry.scalar_valid = dut_->status_scalar_valid_i[port];
      entry.scalar = dut_->status_scalar_i[port];
    }
    for (int bank = 0; bank < kBanks; bank++)
      if (wb_slot[bank] >= 0) rob_[size_t(wb_slot[bank])].wb_seen = true;

    if (offer && dut_->cmpl_ready_i) {
      const Entry& next = rob_[reported_];
      reported_++;
      stats_.reports++;
      if (next.vl_trim) stats_.trims++;
      if (next.exc && next.cause == kCauseHwError) stats_.hw_errors++;
    }

    bool discard_all = false;
    expect_commit_valid_ = commit;
    expect_commit_flush_ = false;
    if (commit) {
      expect_commit_ = rob_.front();
      expect_commit_flush_ = expect_commit_.stops();
      rob_.pop_front();
      reported_--;
      head_ = (head_ + 1) & kIdMask;
      stats_.commits++;
      if (opener) stats_.opener_commits++;
      if (expect_commit_flush_) {
        discard_all = true;
        stats_.traps++;
      }
    }

    if (alloc) {
      rob_.push_back(fresh);
      tail_ = (tail_ + 1) & kIdMask;
      stats_.allocs++;
    }

    expect_flush_valid_ = false;
    expect_flush_all_ = false;
    if (kill_valid && kill_all) discard_all = true;
    if (discard_all) {
      rob_.clear();
      reported_ = 0;
      tail_ = head_;
      expect_flush_valid_ = true;
      expect_flush_all_ = true;
      if (kill_valid && kill_all) stats_.kill_alls++;
    } else if (kill_valid && ckpt_[kill_tag].valid) {
      int index = index_of(ckpt_[kill_tag].id);
      if (index >= 0) {
        expect_flush_valid_ = true;
        expect_flush_id_ = ckpt_[kill_tag].id;
        tail_ = ckpt_[kill_tag].id;
        discard_from(size_t(index));
        stats_.tag_kills++;
      } else {
        stats_.stale_kills++;
      }
    }

    // Rename's checkpoint table, including the cycle it lags a trap
    if (free_ckpt_after_commit_) {
      for (auto& ckpt : ckpt_) ckpt.valid = false;
      free_ckpt_after_commit_ = false;
    }
    if (kill_valid && kill_all) {
      for (auto& ckpt : ckpt_) ckpt.valid = false;
    } else if (kill_valid && ckpt_[kill_tag].valid) {
      unsigned opener = ckpt_[kill_tag].id;
      for (auto& ckpt : ckpt_)
        if (ckpt.valid && (ckpt.id == opener || rob_older(opener, ckpt.id))) ckpt.valid = false;
    }
    if (expect_commit_valid_ && expect_commit_flush_) free_ckpt_after_commit_ = true;
    if (resolve_valid) {
      ckpt_[resolve_tag].valid = false;
      stats_.resolves++;
    }
    if (alloc && !discard_all && chance(15)) {
      unsigned tag = pick(kCheckpoints);
      if (!ckpt_[tag].valid && index_of(fresh.id) >= 0) ckpt_[tag] = Ckpt{true, fresh.id};
    }

    // Rename stalls in the kill cycle and the one after it, and in the
    // cycle it sees a trap commit
    if (hold_alloc_ > 0) hold_alloc_--;
    if (expect_flush_valid_) hold_alloc_ = 1;

    clock();
    if (context_->gotError()) return fail("assertion in the RTL");
    return true;
  }

  std::mt19937 rng_;
  uint64_t cycles_;
  uint64_t cycle_ = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vncv_rob_tb> dut_;
  std::deque<Entry> rob_;
  unsigned head_ = 0, tail_ = 0;
  size_t reported_ = 0;
  std::array<Ckpt, kCheckpoints> ckpt_{};
  Entry expect_commit_;
  bool expect_commit_valid_ = false, expect_commit_flush_ = false;
  bool expect_flush_valid_ = false, expect_flush_all_ = false;
  unsigned expect_flush_id_ = 0;
  int hold_alloc_ = 0;
  bool free_ckpt_after_commit_ = false;
  Stats stats_;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  uint64_t cycles = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 200000;
  std::printf("ncv_rob random test, seed %llu, %llu cycles\n", (unsigned long long)seed, (unsigned long long)cycles);
  Bench bench(seed, cycles);
  int status = bench.run();
  std::printf("%s\n", status == 0 ? "PASS" : "FAIL");
  return status;
}
