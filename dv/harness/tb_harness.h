// ============================================================================
// tb_harness.h
// Host, AXI, MMU and APB models around ncv_top
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"

class Vncv_tb;
class VerilatedContext;
class VerilatedFstC;

namespace tb {

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------

struct AxiConfig {
  unsigned min_latency   = 10;
  unsigned max_latency   = 60;
  double   aw_ready      = 0.8;
  double   w_ready       = 0.8;
  double   ar_ready      = 0.8;
  double   r_gap         = 0.1;
  double   b_gap         = 0.1;
  bool     reorder       = true;   // responses on different IDs in any order
  bool     fixed         = false;  // fixed latency, no backpressure, in order
  unsigned fixed_latency = 40;
  uint64_t lost_release  = 0;      // cycles until a lost read answers late, 0 never
  bool     w_after_aw    = false;  // take W beats only for an accepted AW (+w_after_aw)

  // Set by +w_hold=N. Each burst takes W beats only from 1 to N + 1 cycles
  // after its own AW handshake, and AW stays low 0 to N cycles after each one.
  std::optional<unsigned> w_hold;

  // Set by +read_latency=MIN:MAX. Every read answers MIN to MAX cycles after
  // its AR, in place of the latency that the test chose. Held reads still
  // follow their rule.
  std::optional<std::pair<unsigned, unsigned>> read_spread;
};

struct MmuConfig {
  unsigned min_latency = 1;
  unsigned max_latency = 20;
  double   req_ready   = 0.8;
  double   flush_rate  = 0.0;  // chance per cycle of a TLB flush pulse
};

struct HostConfig {
  double   dispatch_gap        = 0.3;    // chance of an idle dispatch cycle
  double   cmpl_ready          = 0.9;
  double   commit_same_cycle   = 0.5;    // commit in the completion cycle
  unsigned commit_max_delay    = 8;
  double   branch_rate         = 0.0;    // chance per dispatch of a predicted branch
  double   mispredict          = 0.5;
  unsigned wrong_path_max      = 6;
  unsigned resolve_max_delay   = 40;
  double   kill_all_rate       = 0.0;    // chance per cycle
  bool     dispatch_after_trap = false;  // keep dispatching once a trap is reported

  // Chance that a resolve or a trap commit waits up to pair_window cycles
  // for an operation to share its cycle: a resolve for a kill or for its
  // opener to reach the head, a trap commit for a kill or a resolve
  double   pair_events         = 0.5;
  unsigned pair_window         = 8;
};

// ----------------------------------------------------------------------------
// Reads held by a directed test
// ----------------------------------------------------------------------------

// Picks reads by the bytes their burst overlaps (paddr and the bytes above
// it), or by ARID, and holds back their response while every other read
// keeps the configured latency. Occurrence
// counts the matching ARs from 1, and 0 takes every one until the release.
// A held read answers at release_cycle, else delay cycles after its AR, else
// when the test calls release_read().
struct ReadHold {
  std::optional<uint64_t> paddr;
  uint64_t                bytes         = 1;
  std::optional<unsigned> arid;
  unsigned                occurrence    = 1;
  uint64_t                release_cycle = 0;
  uint64_t                delay         = 0;

  // With after_beats set, that many beats answer at the normal latency and
  // the burst pauses before the next one until the hold ends
  unsigned after_beats = 0;

  // Filled in by the AXI model for the last read taken
  unsigned matched      = 0;
  unsigned taken        = 0;
  unsigned id           = 0;
  uint64_t addr         = 0;
  unsigned len          = 0;
  uint64_t ar_cycle     = 0;
  uint64_t answer_cycle = 0;  // first cycle its data may be offered
  uint64_t rlast_cycle  = 0;  // RLAST of the last read answered
  unsigned answered     = 0;
  bool     released     = false;
};

// ----------------------------------------------------------------------------
// Completion seen at the ports
// ----------------------------------------------------------------------------

struct RtlCompletion {
  unsigned rob_idx      = 0;
  bool     exc          = false;
  unsigned cause        = 0;
  uint64_t vstart       = 0;
  bool     vl_trim      = false;
  uint64_t vl           = 0;
  unsigned fflags       = 0;
  bool     vxsat        = false;
  bool     hw_err       = false;
  bool     scalar_valid = false;
  uint64_t scalar       = 0;
};

// One instruction of a test program
struct ProgramEntry {
  ncv::Request request;
};

// Access form of a load or store ("strided segment load"), empty otherwise
std::string access_form(const ncv::Decoded &decoded);

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------

class Harness {
 public:
  Harness(int argc, char **argv, uint64_t seed);
  ~Harness();

  // Models and configuration, set before run()
  Rng         rng;
  Checker     checker;
  PageTable   pages;
  PhysMemory  phys;
  ModelMemory model_memory;
  ncv::Model  model;
  AxiConfig   axi;
  MmuConfig   mmu;
  HostConfig  host;

  uint64_t max_cycles    = 200000;
  size_t   max_in_flight = 28;
  uint64_t stall_cycles = 20000;  // cycles without a completion or commit

  // Writes a byte to both the bus memory and the model's memory
  void preload(uint64_t vaddr, const std::vector<uint8_t> &data);
  void preload64(uint64_t vaddr, uint64_t value);

  // Program in program order, plus a generator for wrong-path filler
  std::vector<ProgramEntry> program;
  std::function<ncv::Request()> wrong_path;

  // Resets, runs the program to the end and checks the final state
  bool run();

  // Starts a new program from its first instruction
  void new_program();

  // Lower level control for directed tests
  void reset(unsigned cycles, bool with_axi = true);
  // axi_rst_ni alone, as the interconnect reset does it, with memory idle
  void reset_axi_only(unsigned cycles);
  void step();
  bool idle() const;
  uint64_t cycle() const { return cycle_; }
  bool     wait_ready(unsigned limit);
  void     run_until_done();
  void     final_checks();

  // APB accesses, each a complete transfer
  uint32_t apb_read(uint32_t address, bool *slverr = nullptr);
  void     apb_write(uint32_t address, uint32_t value, bool *slverr = nullptr);

  // Events for the target tests
  uint64_t first_dispatch_cycle = 0;
  uint64_t last_r_cycle         = 0;
  uint64_t last_w_cycle         = 0;
  uint64_t last_cmpl_cycle      = 0;
  uint64_t ar_count             = 0;
  uint64_t aw_count             = 0;
  unsigned reads_outstanding() const { return unsigned(reads_.size()); }
  bool     ras_irq() const;
  bool     mem_idle() const;

  // Address handshakes as the AXI model takes them
  std::function<void(unsigned id, uint64_t addr, unsigned len)> on_read_address;
  std::function<void(unsigned id, uint64_t addr, unsigned len)> on_write_address;

  // Writes without a B response, those that phys.lost_write_blocks chose and
  // those behind them on their IDs, and the release that answers them
  unsigned withheld_writes() const;
  void     release_lost_writes();

  // B responses held by the interconnect. hold_b() holds every B on an ID
  // that is not offered yet, and those of later writes on it, until
  // open_b(). The next write that covers a block of hold_b_blocks holds its
  // own ID the same way from its AW on. release_b() lets the next count
  // held B on an ID go, in AW order. Each is offered without a gap from the
  // next cycle on, the reset cycles included, and stays valid until taken.
  std::set<uint64_t> hold_b_blocks;
  void               hold_b(unsigned id);
  unsigned           release_b(unsigned id, unsigned count = 1);
  void               open_b(unsigned id);
  unsigned           held_b(unsigned id) const;

  // ARREADY or AWREADY held low by the interconnect while set. W beats are
  // still taken ahead of their AW, as AXI allows, unless w_after_aw or
  // +w_hold is set, and wait for it in AW order.
  bool     hold_ar_ready = false;
  bool     hold_aw_ready = false;
  unsigned w_beats_waiting() const { return unsigned(w_beats_.size()); }

  // Address channels as sampled before every rising edge, reset cycles
  // included
  std::function<void(bool valid, bool ready, unsigned id, uint64_t addr, unsigned len)>
      on_ar_channel;
  std::function<void(bool valid, bool ready, unsigned id, uint64_t addr, unsigned len)>
      on_aw_channel;

  // Write data reaches the bus memory with the B handshake instead of with
  // the W beat, as behind an interconnect that buffers writes, so a read
  // sent before the B returns the old bytes
  bool writes_at_b = false;

  // Lost reads answered now. Their beats are offered without a gap from the
  // next cycle on, the reset cycles included.
  void release_lost_reads();

  // Response channels as sampled before every rising edge, reset cycles
  // included, and the B handshakes with the address of the write answered
  uint64_t b_responses = 0;
  std::function<void(bool valid, bool ready, unsigned id)>            on_b_channel;
  std::function<void(bool valid, bool ready, unsigned id, bool last)> on_r_channel;
  std::function<void(unsigned id, uint64_t addr, unsigned resp)>      on_write_response;

  std::vector<uint64_t> cmpl_cycles;      // per program index, cycle of its completion
  std::vector<uint64_t> dispatch_cycles;  // per program index, cycle of its last dispatch

  // Host operations injected by directed tests, applied on the next step()
  struct Injection {
    bool     kill     = false;
    bool     kill_all = false;
    unsigned tag      = 0;
  };
  std::optional<Injection> inject;
  unsigned                 committed_count() const { return committed_; }
  unsigned                 withdrawn_count() const { return withdrawn_; }
  unsigned                 kill_all_dispatches = 0;  // taken in a kill-all cycle
  size_t                   next_program_index() const { return next_prog_; }
  void set_dispatch_tags(unsigned tags) { forced_tags_ = tags; }

  // Commit, resolve and kill of one cycle chosen by a directed test. They
  // replace the host model's own on the next step(), and a commit takes the
  // oldest instruction.
  struct HostCycle {
    bool commit   = false;
    int  resolve  = -1;  // tag, or -1
    int  kill     = -1;  // tag, or -1
    bool kill_all = false;
  };
  std::optional<HostCycle> directed_cycle;

  // The host model commits nothing of its own accord while set
  bool hold_commits = false;

  // Nothing left to dispatch, on the correct or the wrong path
  bool dispatch_idle() const;
  bool oldest_reported() const;

  // Cycles with two or more of commit, resolve, kill and kill-all, by name
  // ("trap commit of the opener + resolve + kill-all"), and the name of the
  // last cycle with any of them
  std::map<std::string, unsigned> host_cycles;
  std::string                     last_host_cycle;
  void                            print_host_cycles() const;

  // Directed branches: opens one on the next dispatch, with wrong_count
  // wrong-path instructions when mispredicted, and fires its resolve or kill
  // only when fire_branch_events() is called
  void     open_branch(unsigned tag, bool mispredict, unsigned wrong_count);
  void     fire_branch_events();
  uint64_t last_kill_cycle = 0;
  uint64_t r_beats         = 0;
  uint64_t w_beats         = 0;

  // Cycles in which +w_hold alone kept a valid W beat or AW waiting
  uint64_t w_held_cycles   = 0;
  uint64_t aw_held_cycles  = 0;

  // Prints every dispatch, completion, commit and kill (+verbose)
  bool verbose = false;

  // +commit_same=P overrides the chance of a commit in the completion cycle
  double commit_same_override = -1.0;

  // +apb_delay=N delays the first APB access of reset_apb by N cycles
  unsigned apb_delay = 0;

  // Called after the model executes each committed program instruction
  std::function<void(size_t prog, const ncv::Completion &completion)> after_commit;

  // Called in every cycle before the rising edge, with the inputs applied
  std::function<void()> on_sample;

  // Program indices that must complete with a hardware error (cause 19).
  // Their destination is poisoned, so the model's copy is not compared.
  std::set<size_t> hw_error_expected;

  // Memory accesses with a poisoned index, address or data word: the model
  // faults the given element with cause 19 and the completion must carry
  // hw_err, keyed by program index
  std::map<size_t, uint64_t> hw_error_at;

  // Entries of hw_error_at that stand for a poisoned data word rather than an
  // address, index or mask word. A load then writes its whole destination
  // before it traps, and a store yields to an address fault at the element.
  std::set<size_t> hw_error_data;

  // Program indices whose page or access fault the host does not restart.
  // It goes on with the next instruction, so the state that the trap left
  // can be read.
  std::set<size_t> no_restart;

  // Committed program instructions by access form
  std::map<std::string, unsigned> forms_executed;

  // The store committed last writes no byte of the 32-byte block at paddr,
  // as for a W beat sent with every strobe clear. Call from after_commit.
  void expect_block_unwritten(uint64_t paddr);

  // Fails unless at least one access of each form named was committed
  void expect_forms_executed(const std::vector<std::string> &forms);

  // Most read IDs outstanding at the AXI port since the last clear
  unsigned reads_peak = 0;

  // Shortest and longest read latency drawn under +read_latency
  uint64_t spread_low  = UINT64_MAX;
  uint64_t spread_high = 0;

  // Held reads, and the latency of every other read when read_latency is set
  std::vector<ReadHold> read_holds;
  size_t                hold_read(const ReadHold &rule);
  void                  release_read(size_t rule);
  unsigned              reads_held() const;
  std::function<unsigned(unsigned id, uint64_t addr, unsigned len)> read_latency;

  // R handshakes as the AXI model takes them, with the address of the beat
  std::function<void(unsigned id, uint64_t beat, bool last)> on_read_beat;

  // Expected traps and trims of committed program instructions, in order
  struct Trap {
    size_t   prog    = 0;
    unsigned cause   = 0;  // 0 for a trimmed vl
    uint64_t vstart  = 0;  // or the new vl
  };
  std::vector<Trap> traps;

  // ROB index of the record for a program index, -1 when none is in flight
  int rob_of(size_t prog) const;

 private:
  struct Record;
  struct Branch;
  struct ReadTxn;
  struct WriteTxn;
  struct MmuTxn;

  void drive_inputs();
  void host_decide_commit();
  void sample_and_update();
  void axi_drive();
  void axi_update();
  void mmu_drive();
  void mmu_update();
  void host_drive();
  void check_reset_outputs();
  void apply_read_holds(ReadTxn &txn);

  int64_t  on_completion(const RtlCompletion &completion);
  void     check_completion_fields(const Record &record, const RtlCompletion &completion);
  bool     commit_oldest();
  void     discard_from(size_t position);
  void     handle_trap(const Record &record, const ncv::Completion &expected);
  void     resolve_tag(unsigned tag);
  void     note_host_cycle(const RtlCompletion &completion, bool kill_now, const Injection &kill);
  ncv::Request next_request(bool &wrong);
  void     apply_write_beat(uint64_t address, const uint8_t *data, const uint8_t *strobe,
                            std::vector<std::pair<uint64_t, uint8_t>> *deferred = nullptr);
  void     compare_completion(const Record &record, const ncv::Completion &expected,
                              bool hw_expected = false);
  bool     program_done() const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vncv_tb>          top_;
  uint64_t                          cycle_ = 0;
  bool                              in_reset_ = false;

  // Host state
  std::deque<Record>              records_;
  std::vector<Branch>             branches_;
  size_t                          next_prog_    = 0;
  uint64_t                        next_seq_     = 0;
  unsigned                        next_rob_     = 0;
  unsigned                        committed_    = 0;
  unsigned                        withdrawn_    = 0;
  uint64_t                        last_progress_ = 0;
  bool                            dispatch_pending_ = false;
  ncv::Request                    pending_request_;
  bool                            pending_wrong_ = false;
  int                             pending_prog_  = -1;
  unsigned                        pending_tags_  = 0;
  std::map<size_t, uint64_t>      restart_vstart_;
  bool                            commit_now_   = false;
  bool                            restart_now_  = false;
  bool                            resolving_    = false;
  uint64_t                        resolved_seq_ = UINT64_MAX;  // opener of the tag resolved now
  bool                            cmpl_ready_now_ = false;
  unsigned                        forced_tags_  = 0;
  bool                            wrong_path_mode_ = false;
  unsigned                        wrong_left_   = 0;

  // AXI state
  std::map<unsigned, std::unique_ptr<ReadTxn>> reads_;   // by ARID
  std::deque<std::unique_ptr<WriteTxn>>        writes_;  // AW order
  std::deque<std::vector<uint8_t>>             w_beats_; // data and strobes before their AW
  std::map<unsigned, unsigned>                 write_ids_busy_;
  bool     r_active_ = false;
  unsigned r_id_     = 0;
  bool     b_active_ = false;
  unsigned b_id_     = 0;
  unsigned b_resp_   = 0;
  bool     aw_ready_ = false;
  bool     w_ready_  = false;
  bool     ar_ready_ = false;
  uint64_t aw_hold_until_ = 0;
  bool     w_held_  = false;
  bool     aw_held_ = false;

  // IDs on which the interconnect holds every B response not yet offered
  std::set<unsigned> held_b_ids_;

  // Expected byte writes of committed stores, oldest first, per address
  struct PendingByte {
    uint64_t             seq;
    uint8_t              value;
    bool                 unordered;
    std::vector<uint8_t> merged;  // further values of a strided store through x0
  };
  std::unordered_map<uint64_t, std::deque<PendingByte>> pending_bytes_;
  uint64_t current_seq_      = 0;
  bool     current_unordered_ = false;
  bool     current_merged_    = false;
  uint64_t pending_byte_count_ = 0;

  // MMU state
  std::vector<std::unique_ptr<MmuTxn>> mmu_txns_;
  bool                                 mmu_ready_ = false;
  bool                                 slot_busy_[2] = {false, false};
};

}  // namespace tb
