// ============================================================================
// ncv_rename_test.cpp
// Random rename, commit, kill and flush against a model
// ============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vncv_rename_tb.h"
#include "verilated.h"

namespace {

constexpr int kArchRegs = 32;
constexpr int kPhysRegs = 64;
constexpr int kRobEntries = 32;
constexpr int kCheckpoints = 4;
constexpr int kMaxGroup = 8;
constexpr int kListDepth = 32;
constexpr unsigned kRobIdMask = 0x3f;

enum Fu { kFuAlu = 1, kFuMul = 2, kFuFpu = 3, kFuPerm = 4, kFuLoad = 5, kFuStore = 6 };
enum Queue { kQueueInt = 0, kQueueMulFp = 1, kQueuePerm = 2, kQueueLdSt = 3 };
constexpr unsigned kCauseIllegal = 2;

int emul_regs(unsigned emul) {
  switch (emul) {
    case 1: return 2;
    case 2: return 4;
    case 3: return 8;
    default: return 1;
  }
}

int queue_of(unsigned fu) {
  switch (fu) {
    case kFuMul:
    case kFuFpu: return kQueueMulFp;
    case kFuPerm: return kQueuePerm;
    case kFuLoad:
    case kFuStore: return kQueueLdSt;
    default: return kQueueInt;
  }
}

bool rob_older(unsigned a, unsigned b) {
  return (((a & 0x1f) < (b & 0x1f)) != (((a >> 5) & 1) != ((b >> 5) & 1)));
}

uint64_t pack_group(const std::array<int, kMaxGroup>& regs) {
  uint64_t value = 0;
  for (int slot = 0; slot < kMaxGroup; slot++) value |= uint64_t(regs[slot] & 0x3f) << (6 * slot);
  return value;
}

int group_slot(uint64_t value, int slot) { return int((value >> (6 * slot)) & 0x3f); }

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------

struct Uop {
  unsigned fu = kFuAlu;
  bool illegal = false;
  bool no_exec = false;
  bool vd_write = true;
  bool scalar_dest = false;
  uint64_t scalar = 0;
  unsigned vs1_base = 0, vs1_emul = 0;
  unsigned vs2_base = 0, vs2_emul = 0;
  unsigned vd_base = 0, vd_emul = 0;
  unsigned nf = 0;
  unsigned tags = 0;

  bool allocates() const { return !illegal && !no_exec; }
  bool writes() const { return allocates() && vd_write; }

  int vd_regs() const {
    int per_field = emul_regs(vd_emul);
    if (fu == kFuLoad || fu == kFuStore) {
      int total = per_field * int(nf + 1);
      return total > kMaxGroup ? kMaxGroup : total;
    }
    return per_field;
  }

  int alloc_regs() const { return writes() ? vd_regs() : 0; }
};

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------
// Written from the renaming rules: FIFO free lists per parity with
// checkpointed read pointers, a retirement map with committed pointers,
// group allocation alternating from even with fallback, one snapshot per
// tag set, and the stall cycles around kills and trap commits.

struct FreeList {
  std::vector<int> fifo;  // every register ever pushed, in order
  size_t head = 0;
  size_t commit_head = 0;

  int count() const { return int(fifo.size() - head); }
  int pop() { return fifo[head++]; }
  void push(int preg) { fifo.push_back(preg); }
};

struct Checkpoint {
  bool valid = false;
  unsigned rob_id = 0;
  std::array<int, kArchRegs> map{};
  size_t head_even = 0;
  size_t head_odd = 0;
};

struct Renamed {
  unsigned rob_id;
  int nregs;
  std::array<int, kMaxGroup> vd_old;
};

struct Commit {
  bool valid = false;
  unsigned rob_id = 0;
  bool flush = false;
  unsigned vd_base = 0;
  int nregs = 0;
  std::array<int, kMaxGroup> vd_new{};
  std::array<int, kMaxGroup> vd_old{};
};

struct Expect {
  bool ready = false;
  std::array<int, kMaxGroup> vd_new{};
  std::array<int, kMaxGroup> vd_old{};
  std::array<int, kMaxGroup> vs1{};
  std::array<int, kMaxGroup> vs2{};
  int v0 = 0;
  bool fallback = false;
};

struct Model {
  std::array<int, kArchRegs> map{};
  std::array<int, kArchRegs> retire{};
  FreeList even, odd;
  std::array<Checkpoint, kCheckpoints> ckpt{};
  std::deque<Renamed> renamed;
  bool kill_seen = false;
  bool kill_all_seen = false;

  void reset() {
    for (int areg = 0; areg < kArchRegs; areg++) map[areg] = retire[areg] = areg;
    even = FreeList();
    odd = FreeList();
    for (int preg = kArchRegs; preg < kPhysRegs; preg++) (preg & 1 ? odd : even).push(preg);
    for (auto& entry : ckpt) entry.valid = false;
    renamed.clear();
    kill_seen = false;
    kill_all_seen = false;
  }

  // Allocation order for a group of n registers
  bool allocate(int n, std::array<int, kMaxGroup>& regs, bool take) {
    int even_left = even.count();
    int odd_left = odd.count();
    size_t even_head = even.head;
    size_t odd_head = odd.head;
    bool fallback = false;
    for (int slot = 0; slot < n; slot++) {
      bool want_odd = (n == 1) ? (odd_left > even_left) : (slot & 1);
      bool use_odd = want_odd;
      if (want_odd && odd_left == 0) use_odd = false;
      if (!want_odd && even_left == 0) use_odd = true;
      fallback |= use_odd != want_odd;
      if (use_odd) {
        regs[slot] = odd.fifo[odd_head++];
        odd_left--;
      } else {
        regs[slot] = even.fifo[even_head++];
        even_left--;
      }
    }
    if (take) {
      even.head = even_head;
      odd.head = odd_head;
    }
    return fallback;
  }

  Expect predict(const Uop& uop, bool rob_ready, unsigned queue_ready, bool kill, const Commit& commit) {
    Expect expect;
    bool stall = kill || kill_seen || (commit.valid && commit.flush);
    int need = uop.alloc_regs();
    bool regs_ok = even.count() + odd.count() >= need;
    bool queue_ok = !uop.allocates() || ((queue_ready >> queue_of(uop.fu)) & 1);
    expect.ready = !stall && rob_ready && regs_ok && queue_ok;
    if (regs_ok && need > 0) expect.fallback = allocate(need, expect.vd_new, false);
    for (int slot = 0; slot < kMaxGroup; slot++) {
      expect.vd_old[slot] = map[(uop.vd_base + slot) % kArchRegs];
      expect.vs1[slot] = map[(uop.vs1_base + slot) % kArchRegs];
      expect.vs2[slot] = map[(uop.vs2_base + slot) % kArchRegs];
    }
    expect.v0 = map[0];
    return expect;
  }

  void restore_retire() {
    map = retire;
    even.head = even.commit_head;
    odd.head = odd.commit_head;
    for (auto& entry : ckpt) entry.valid = false;
    renamed.clear();
  }

  // One clock edge. Returns an error string, empty when consistent.
  std::string step(const Uop& uop, bool fire, unsigned rob_id, bool kill_valid, bool kill_all,
                   unsigned kill_tag, bool resolve_valid, unsigned resolve_tag, const Commit& commit) {
    std::string error;
    unsigned resolve_mask = resolve_valid ? (1u << resolve_tag) : 0u;

    // Rename, which sees the free lists before this cycle's releases
    if (fire) {
      unsigned opens = uop.tags & ~resolve_mask;
      for (int tag = 0; tag < kCheckpoints; tag++) {
        if ((opens >> tag) & 1) {
          ckpt[tag].valid = true;
          ckpt[tag].rob_id = rob_id;
          ckpt[tag].map = map;
          ckpt[tag].head_even = even.head;
          ckpt[tag].head_odd = odd.head;
        }
      }
      Renamed entry{rob_id, uop.alloc_regs(), {}};
      std::array<int, kMaxGroup> regs{};
      allocate(entry.nregs, regs, true);
      for (int slot = 0; slot < entry.nregs; slot++) {
        entry.vd_old[slot] = map[(uop.vd_base + slot) % kArchRegs];
        map[(uop.vd_base + slot) % kArchRegs] = regs[slot];
      }
      renamed.push_back(entry);
    }

    // Commit
    if (commit.valid) {
      if (renamed.empty() || renamed.front().rob_id != commit.rob_id)
        error = "commit does not name the oldest renamed instruction";
      else
        renamed.pop_front();
      for (int slot = 0; slot < commit.nregs; slot++) {
        retire[(commit.vd_base + slot) % kArchRegs] = commit.vd_new[slot];
        (commit.vd_old[slot] & 1 ? odd : even).push(commit.vd_old[slot]);
        (commit.vd_new[slot] & 1 ? odd : even).commit_head++;
      }
    }

    // Restores
    bool tag_open = kill_valid && !kill_all && ckpt[kill_tag].valid;
    bool retire_restore = (commit.valid && commit.flush) || kill_all_seen;
    if (retire_restore) {
      restore_retire();
    } else if (kill_valid && kill_all) {
      for (auto& entry : ckpt) entry.valid = false;
    } else if (tag_open) {
      const Checkpoint killed = ckpt[kill_tag];
      map = killed.map;
      even.head = killed.head_even;
      odd.head = killed.head_odd;
      for (auto& entry : ckpt)
        if (entry.valid && (entry.rob_id == killed.rob_id || rob_older(killed.rob_id, entry.rob_id)))
          entry.valid = false;
      while (!renamed.empty() && !rob_older(renamed.back().rob_id, killed.rob_id)) renamed.pop_back();
    }
    for (int tag = 0; tag < kCheckpoints; tag++)
      if ((resolve_mask >> tag) & 1) ckpt[tag].valid = false;

    kill_seen = kill_valid && (kill_all || tag_open);
    kill_all_seen = kill_valid && kill_all;
    return error;
  }

  // Every register is free, mapped or awaiting release, exactly once
  std::string check_partition() const {
    std::array<int, kPhysRegs> owners{};
    int even_count = 0, odd_count = 0;
    for (size_t index = even.head; index < even.fifo.size(); index++, even_count++)
      owners[even.fifo[index]]++;
    for (size_t index = odd.head; index < odd.fifo.size(); index++, odd_count++)
      owners[odd.fifo[index]]++;
    if (even.fifo.size() - even.commit_head > size_t(kListDepth) ||
        odd.fifo.size() - odd.commit_head > size_t(kListDepth))
      return "free list beyond its depth";
    for (int areg = 0; areg < kArchRegs; areg++) owners[map[areg]]++;
    for (const auto& entry : renamed)
      for (int slot = 0; slot < entry.nregs; slot++) owners[entry.vd_old[slot]]++;
    for (int preg = 0; preg < kPhysRegs; preg++)
      if (owners[preg] != 1) return "register p" + std::to_string(preg) + " has " +
                                    std::to_string(owners[preg]) + " owners";
    return "";
  }
};

// ----------------------------------------------------------------------------
// ROB and host stand-in
// ----------------------------------------------------------------------------

struct RobEntry {
  unsigned rob_id;
  unsigned vd_base;
  int nregs;
  std::array<int, kMaxGroup> vd_new;
  std::array<int, kMaxGroup> vd_old;
  bool trap;
  uint64_t ready_cycle;
};

struct Stats {
  uint64_t renames = 0, groups8 = 0, fallbacks = 0, reg_stalls = 0, commits = 0, traps = 0;
  uint64_t tag_kills = 0, empty_kills = 0, kill_alls = 0, resolves = 0, multi_tag = 0;
  uint64_t resets = 0, masked_opens = 0, complete_at_alloc = 0, opener_commits = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, uint64_t cycles) : rng_(seed), cycles_(cycles) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    dut_ = std::make_unique<Vncv_rename_tb>(context_.get());
    trace_ = std::getenv("NCV_TRACE") != nullptr;
  }

  int run() {
    reset();
    for (uint64_t cycle = 0; cycle < cycles_; cycle++) {
      cycle_ = cycle;
      if (cycle > 0 && cycle % 40000 == 0) reset();
      if (!tick()) return 1;
    }
    std::printf(
        "renames %llu (lmul8 %llu, fallback %llu, complete %llu), register stalls %llu, commits %llu, "
        "trap flushes %llu\n",
        ull(stats_.renames), ull(stats_.groups8), ull(stats_.fallbacks), ull(stats_.complete_at_alloc),
        ull(stats_.reg_stalls), ull(stats_.commits), ull(stats_.traps));
    std::printf(
        "tag kills %llu, kills of closed tags %llu, kill-alls %llu, resolves %llu, multi-tag opens %llu, "
        "masked opens %llu, resets %llu, openers committed in their resolve cycle %llu\n",
        ull(stats_.tag_kills), ull(stats_.empty_kills), ull(stats_.kill_alls), ull(stats_.resolves),
        ull(stats_.multi_tag), ull(stats_.masked_opens), ull(stats_.resets), ull(stats_.opener_commits));
    bool covered = stats_.fallbacks > 0 && stats_.traps > 0 && stats_.tag_kills > 0 && stats_.kill_alls > 0 &&
                   stats_.multi_tag > 0 && stats_.reg_stalls > 0 && stats_.masked_opens > 0 &&
                   stats_.opener_commits > 0;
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

  void clock() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
  }

  void reset() {
    dut_->rst_ni = 0;
    dut_->uop_valid_i = 0;
    dut_->commit_valid_i = 0;
    dut_->kill_valid_i = 0;
    dut_->resolve_valid_i = 0;
    dut_->clk_i = 0;
    dut_->eval();
    clock();
    clock();
    dut_->rst_ni = 1;
    dut_->eval();
    model_.reset();
    rob_.clear();
    tail_id_ = 0;
    pending_commit_ = Commit();
    have_uop_ = false;
    stats_.resets++;
  }

  unsigned open_tags() const {
    unsigned mask = 0;
    for (int tag = 0; tag < kCheckpoints; tag++)
      if (model_.ckpt[tag].valid) mask |= 1u << tag;
    return mask;
  }

  Uop random_uop() {
    Uop uop;
    static const unsigned fus[] = {kFuAlu, kFuAlu, kFuMul, kFuFpu, kFuPerm, kFuLoad, kFuLoad, kFuStore};
    uop.fu = fus[pick(8)];
    uop.illegal = chance(4);
    uop.no_exec = chance(4);
    uop.vd_write = uop.fu != kFuStore && !chance(10);
    uop.scalar_dest = uop.no_exec && chance(50);
    uop.scalar = (uint64_t(rng_()) << 32) | rng_();
    uop.vd_emul = pick(4);
    if (chance(10)) uop.vd_emul = 5 + pick(3);
    if ((uop.fu == kFuLoad || uop.fu == kFuStore) && chance(30)) {
      int per_field = emul_regs(uop.vd_emul);
      uop.nf = pick(unsigned(kMaxGroup / per_field));
    }
    int regs = uop.vd_regs();
    int align = 1;
    while (align < regs) align <<= 1;
    uop.vd_base = pick(kArchRegs) & ~unsigned(align - 1);
    uop.vs1_emul = pick(4);
    uop.vs1_base = pick(kArchRegs) & ~((1u << uop.vs1_emul) - 1);
    uop.vs2_emul = pick(4);
    uop.vs2_base = pick(kArchRegs) & ~((1u << uop.vs2_emul) - 1);

    // Tags of free checkpoints only, as the host reuses a tag after it is freed
    unsigned free_tags = ~open_tags() & 0xf;
    if (free_tags != 0 && chance(12)) {
      uop.tags = (pick(15) + 1) & free_tags;
    }
    return uop;
  }

  // Fields of one model commit into the DUT inputs
  void drive_commit(const Commit& commit) {
    dut_->commit_valid_i = commit.valid;
    dut_->commit_rob_id_i = commit.rob_id;
    dut_->commit_flush_i = commit.flush;
    dut_->commit_vd_base_i = commit.vd_base;
    dut_->commit_vd_nregs_i = unsigned(commit.nregs);
    dut_->commit_vd_new_i = pack_group(commit.vd_new);
    dut_->commit_vd_old_i = pack_group(commit.vd_old);
  }

  bool fail(const std::string& what) {
    std::printf("FAIL cycle %llu: %s\n", ull(cycle_), what.c_str());
    return false;
  }

  bool tick() {
    // Offered micro-op
    if (!have_uop_ && chance(80)) {
      uop_ = random_uop();
      have_uop_ = true;
    }
    bool uop_valid = have_uop_ && chance(90);

    // Host choices for this cycle
    bool kill_valid = false, kill_all = false, resolve_valid = false;
    unsigned kill_tag = 0, resolve_tag = 0;
    unsigned opened = open_tags();
    if (chance(1)) {
      kill_valid = true;
      kill_all = chance(25);
      kill_tag = pick(kCheckpoints);
      if (!kill_all && opened != 0 && chance(80)) {
        do kill_tag = pick(kCheckpoints);
        while (!((opened >> kill_tag) & 1));
      }
    }
    if (chance(6)) {
      resolve_valid = true;
      resolve_tag = pick(kCheckpoints);
      if (opened != 0 && chance(70)) {
        do resolve_tag = pick(kCheckpoints);
        while (!((opened >> resolve_tag) & 1));
      } else if (have_uop_ && uop_.tags != 0) {
        do resolve_tag = pick(kCheckpoints);
        while (!((uop_.tags >> resolve_tag) & 1));
      }
    }
    bool head_ready = !rob_.empty() && rob_.front().ready_cycle <= cycle_;
    for (int tag = 0; tag < kCheckpoints; tag++)
      if (head_ready && model_.ckpt[tag].valid && model_.ckpt[tag].rob_id == rob_.front().rob_id &&
          chance(20)) {
        resolve_valid = true;
        resolve_tag = unsigned(tag);
      }
    if (kill_valid && resolve_valid && resolve_tag == kill_tag) resolve_valid = false;

    // Host commit of the oldest entry, never past an opener whose tag stays
    // open after this cycle. Rename sees the commit one cycle later.
    bool commit_now = false;
    bool commit_opener = false;
    if (head_ready && chance(60)) {
      commit_now = true;
      for (int tag = 0; tag < kCheckpoints; tag++) {
        if (!model_.ckpt[tag].valid || model_.ckpt[tag].rob_id != rob_.front().rob_id) continue;
        commit_opener = true;
        if (!resolve_valid || resolve_tag != unsigned(tag)) commit_now = false;
      }
    }

    bool rob_ready = rob_.size() < size_t(kRobEntries) && chance(90);
    unsigned queue_ready = 0;
    for (int queue = 0; queue < 4; queue++)
      if (chance(85)) queue_ready |= 1u << queue;

    // Drive
    dut_->uop_valid_i = uop_valid;
    dut_->uop_fu_i = uop_.fu;
    dut_->uop_illegal_i = uop_.illegal;
    dut_->uop_no_exec_i = uop_.no_exec;
    dut_->uop_vd_write_i = uop_.vd_write;
    dut_->uop_scalar_dest_i = uop_.scalar_dest;
    dut_->uop_scalar_i = uop_.scalar;
    dut_->uop_vs1_base_i = uop_.vs1_base;
    dut_->uop_vs1_emul_i = uop_.vs1_emul;
    dut_->uop_vs2_base_i = uop_.vs2_base;
    dut_->uop_vs2_emul_i = uop_.vs2_emul;
    dut_->uop_vd_base_i = uop_.vd_base;
    dut_->uop_vd_emul_i = uop_.vd_emul;
    dut_->uop_nf_i = uop_.nf;
    dut_->uop_tags_i = uop_.tags;
    dut_->alloc_ready_i = rob_ready;
    dut_->tail_id_i = tail_id_;
    dut_->queue_ready_i = queue_ready;
    dut_->kill_valid_i = kill_valid;
    dut_->kill_all_i = kill_all;
    dut_->kill_tag_i = kill_tag;
    dut_->resolve_valid_i = resolve_valid;
    dut_->resolve_tag_i = resolve_tag;
    drive_commit(pending_commit_);
    dut_->eval();

    // Checkpoint outputs
    for (int tag = 0; tag < kCheckpoints; tag++) {
      bool valid = (dut_->ckpt_valid_o >> tag) & 1;
      if (valid != model_.ckpt[tag].valid) return fail("checkpoint " + std::to_string(tag) + " valid");
      unsigned id = (dut_->ckpt_rob_id_o >> (6 * tag)) & 0x3f;
      if (valid && id != model_.ckpt[tag].rob_id) return fail("checkpoint " + std::to_string(tag) + " rob id");
    }

    // Rename outputs
    Expect expect = model_.predict(uop_, rob_ready, queue_ready, kill_valid, pending_commit_);
    if (uop_valid && bool(dut_->uop_ready_o) != expect.ready)
      return fail(std::string("uop_ready ") + (expect.ready ? "low" : "high"));
    bool fire = uop_valid && expect.ready;
    if (bool(dut_->alloc_valid_o) != fire) return fail("rob_alloc_valid");
    if (bool(dut_->issue_valid_o) != (fire && uop_.allocates())) return fail("issue_valid");
    uint64_t alloc_mask = 0;
    if (fire) {
      int nregs = uop_.alloc_regs();
      if (bool(dut_->alloc_complete_o) != !uop_.allocates()) return fail("alloc complete");
      if (bool(dut_->alloc_exc_o) != uop_.illegal) return fail("alloc exc");
      if (uop_.illegal && dut_->alloc_cause_o != kCauseIllegal) return fail("alloc cause");
      bool scalar_valid = !uop_.illegal && uop_.no_exec && uop_.scalar_dest;
      if (bool(dut_->alloc_scalar_valid_o) != scalar_valid) return fail("alloc scalar_valid");
      if (scalar_valid && dut_->alloc_scalar_o != uop_.scalar) return fail("alloc scalar");
      if (bool(dut_->alloc_vd_write_o) != uop_.writes()) return fail("alloc vd_write");
      if (bool(dut_->alloc_is_store_o) != (uop_.allocates() && uop_.fu == kFuStore)) return fail("is_store");
      if (bool(dut_->alloc_is_load_o) != (uop_.allocates() && uop_.fu == kFuLoad)) return fail("is_load");
      if (dut_->alloc_vd_nregs_o != unsigned(nregs)) return fail("alloc vd_nregs");
      if (dut_->alloc_tags_o != uop_.tags) return fail("alloc tags");
      for (int slot = 0; slot < nregs; slot++) {
        if (group_slot(dut_->alloc_vd_new_o, slot) != expect.vd_new[slot])
          return fail("vd_new slot " + std::to_string(slot) + " got p" +
                      std::to_string(group_slot(dut_->alloc_vd_new_o, slot)) + " expected p" +
                      std::to_string(expect.vd_new[slot]));
        if (group_slot(dut_->issue_vd_o, slot) != expect.vd_new[slot]) return fail("issue vd_preg");
        if (group_slot(dut_->alloc_vd_old_o, slot) != expect.vd_old[slot]) return fail("alloc vd_old");
        alloc_mask |= uint64_t(1) << expect.vd_new[slot];
      }
      if (uop_.allocates()) {
        if (dut_->issue_rob_id_o != tail_id_) return fail("issue rob id");
        for (int slot = 0; slot < uop_.vd_regs(); slot++)
          if (group_slot(dut_->issue_vd_old_o, slot) != expect.vd_old[slot]) return fail("issue vd_old_preg");
        for (int slot = 0; slot < emul_regs(uop_.vs1_emul); slot++)
          if (group_slot(dut_->issue_vs1_o, slot) != expect.vs1[slot]) return fail("vs1_preg");
        for (int slot = 0; slot < emul_regs(uop_.vs2_emul); slot++)
          if (group_slot(dut_->issue_vs2_o, slot) != expect.vs2[slot]) return fail("vs2_preg");
        if (int(dut_->issue_v0_o) != expect.v0) return fail("v0_preg");
      }
      stats_.renames++;
      if (nregs == 8) stats_.groups8++;
      if (expect.fallback) stats_.fallbacks++;
      if (!uop_.allocates()) stats_.complete_at_alloc++;
      if (__builtin_popcount(uop_.tags) > 1) stats_.multi_tag++;
      if (resolve_valid && ((uop_.tags >> resolve_tag) & 1)) stats_.masked_opens++;
    } else if (uop_valid && !expect.ready && model_.even.count() + model_.odd.count() < uop_.alloc_regs()) {
      stats_.reg_stalls++;
    }
    if (dut_->preg_alloc_o != alloc_mask) return fail("preg_alloc");

    if (trace_) {
      std::printf("%llu: fire %d id %u nregs %d base %u tags %x | kill %d all %d tag %u | resolve %d tag %u | commit %d id %u flush %d nregs %d old",
                  ull(cycle_), fire, tail_id_, uop_.alloc_regs(), uop_.vd_base, uop_.tags, kill_valid, kill_all,
                  kill_tag, resolve_valid, resolve_tag, pending_commit_.valid, pending_commit_.rob_id,
                  pending_commit_.flush, pending_commit_.nregs);
      for (int slot = 0; slot < pending_commit_.nregs; slot++) std::printf(" p%d", pending_commit_.vd_old[slot]);
      std::printf(" | free %d %d | new", model_.even.count(), model_.odd.count());
      for (int slot = 0; fire && slot < uop_.alloc_regs(); slot++) std::printf(" p%d", expect.vd_new[slot]);
      std::printf("\n");
    }

    // Model edge
    unsigned opener = model_.ckpt[kill_tag].rob_id;
    std::string error = model_.step(uop_, fire, tail_id_, kill_valid, kill_all, kill_tag, resolve_valid,
                                    resolve_tag, pending_commit_);
    if (!error.empty()) return fail(error);

    // ROB stand-in, in the order the ROB applies them: allocation, commit,
    // then the kill
    if (fire) {
      RobEntry entry{tail_id_, uop_.vd_base, uop_.alloc_regs(), expect.vd_new, expect.vd_old, false,
                     cycle_ + 1 + pick(12)};
      entry.trap = uop_.allocates() && chance(3);
      if (uop_.illegal) entry.trap = true;
      rob_.push_back(entry);
      tail_id_ = (tail_id_ + 1) & kRobIdMask;
    }
    Commit next_commit;
    if (commit_now) {
      const RobEntry& oldest = rob_.front();
      next_commit.valid = true;
      next_commit.rob_id = oldest.rob_id;
      next_commit.flush = oldest.trap;
      next_commit.vd_base = oldest.vd_base;
      next_commit.nregs = oldest.nregs;
      next_commit.vd_new = oldest.vd_new;
      next_commit.vd_old = oldest.vd_old;
      rob_.pop_front();
      stats_.commits++;
      if (commit_opener) stats_.opener_commits++;
      if (oldest.trap) {
        stats_.traps++;
        rob_.clear();
        tail_id_ = (oldest.rob_id + 1) & kRobIdMask;
      }
    }
    if (kill_valid && kill_all) {
      stats_.kill_alls++;
      if (!rob_.empty()) tail_id_ = rob_.front().rob_id;
      rob_.clear();
    } else if (kill_valid && ((opened >> kill_tag) & 1)) {
      bool live = false;
      for (const auto& entry : rob_) live |= entry.rob_id == opener;
      if (live) {
        while (!rob_.empty() && !rob_older(rob_.back().rob_id, opener)) rob_.pop_back();
        tail_id_ = opener;
      }
      stats_.tag_kills++;
    } else if (kill_valid) {
      stats_.empty_kills++;
    }
    if (resolve_valid) stats_.resolves++;

    // Dispatch discards its front end on a kill or trap flush
    bool front_end_flush = (kill_valid && (kill_all || ((opened >> kill_tag) & 1))) ||
                           (kill_valid && have_uop_ && ((uop_.tags >> kill_tag) & 1)) ||
                           (pending_commit_.valid && pending_commit_.flush);
    if (fire || front_end_flush) have_uop_ = false;
    if (have_uop_ && resolve_valid) uop_.tags &= ~(1u << resolve_tag);
    pending_commit_ = next_commit;

    clock();

    error = model_.check_partition();
    if (!error.empty()) return fail(error);
    if (context_->gotError()) return fail("assertion in the RTL");
    return true;
  }

  std::mt19937 rng_;
  uint64_t cycles_;
  uint64_t cycle_ = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vncv_rename_tb> dut_;
  Model model_;
  std::deque<RobEntry> rob_;
  unsigned tail_id_ = 0;
  Commit pending_commit_;
  Uop uop_;
  bool have_uop_ = false;
  bool trace_ = false;
  Stats stats_;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  uint64_t cycles = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 200000;
  std::printf("ncv_rename random test, seed %llu, %llu cycles\n", (unsigned long long)seed,
              (unsigned long long)cycles);
  Bench bench(seed, cycles);
  int status = bench.run();
  std::printf("%s\n", status == 0 ? "PASS" : "FAIL");
  return status;
}
