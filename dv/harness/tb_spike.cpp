// ============================================================================
// tb_spike.cpp
// Replay of Spike commit logs as a test program
// ============================================================================

#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#ifndef NCV_SPIKE_MODEL_ONLY
#include "tb_harness.h"
#endif
#include "tb_spike.h"

namespace tb {

namespace {

// ----------------------------------------------------------------------------
// ELF image
// ----------------------------------------------------------------------------

bool load_elf(const std::string &path, std::vector<Segment> &segments) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return false;
  std::vector<uint8_t> image((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (image.size() < 64 || std::memcmp(image.data(), "\x7f" "ELF", 4) != 0 || image[4] != 2)
    return false;
  auto u16 = [&](size_t at) { uint16_t v; std::memcpy(&v, &image[at], 2); return v; };
  auto u64 = [&](size_t at) { uint64_t v; std::memcpy(&v, &image[at], 8); return v; };
  uint64_t phoff = u64(0x20);
  unsigned phentsize = u16(0x36);
  unsigned phnum     = u16(0x38);
  for (unsigned k = 0; k < phnum; k++) {
    size_t header = phoff + size_t(k) * phentsize;
    if (header + 56 > image.size()) return false;
    uint32_t type;
    std::memcpy(&type, &image[header], 4);
    if (type != 1) continue;
    uint64_t offset = u64(header + 8);
    uint64_t vaddr  = u64(header + 16);
    uint64_t filesz = u64(header + 32);
    uint64_t memsz  = u64(header + 40);
    if (offset + filesz > image.size()) return false;
    Segment segment{vaddr, std::vector<uint8_t>(memsz, 0)};
    std::memcpy(segment.bytes.data(), &image[offset], filesz);
    segments.push_back(std::move(segment));
  }
  return !segments.empty();
}

// ----------------------------------------------------------------------------
// Commit log
// ----------------------------------------------------------------------------

bool parse_register_bytes(const std::string &text, std::vector<uint8_t> &bytes) {
  if (text.size() != 2 + 2 * ncv::kVlenb || text.compare(0, 2, "0x") != 0) return false;
  bytes.assign(ncv::kVlenb, 0);
  for (unsigned k = 0; k < ncv::kVlenb; k++) {
    size_t at = 2 + 2 * (ncv::kVlenb - 1 - k);
    bytes[k]  = uint8_t(std::stoul(text.substr(at, 2), nullptr, 16));
  }
  return true;
}

bool is_vector(uint32_t insn) {
  unsigned opcode = insn & 0x7f;
  unsigned width  = (insn >> 12) & 7;
  if (opcode == 0x57) return width != 7;
  if (opcode == 0x07 || opcode == 0x27) return width == 0 || width >= 5;
  return false;
}

}  // namespace

// ----------------------------------------------------------------------------
// Parse
// ----------------------------------------------------------------------------

bool parse_spike(const std::string &prefix, SpikeTrace &trace, std::string &error) {
  if (!load_elf(prefix + ".elf", trace.segments)) {
    error = "cannot read " + prefix + ".elf";
    return false;
  }
  std::ifstream log(prefix + ".log");
  if (!log) {
    error = "cannot read " + prefix + ".log";
    return false;
  }

  uint64_t    xreg[32] = {};
  uint64_t    freg[32] = {};
  uint64_t    vl = 0, vtype = 1ull << 63;
  unsigned    frm = 0, vxrm = 0;
  std::string line;
  unsigned    lines = 0;
  bool        ended = false;

  while (std::getline(log, line)) {
    std::istringstream in(line);
    std::string core, hart, privilege, pc, insn_text;
    if (!(in >> core >> hart >> privilege >> pc >> insn_text) || core != "core") continue;
    lines++;
    if (insn_text.size() < 4 || insn_text.front() != '(') {
      error = "unparsed line: " + line;
      return false;
    }
    uint32_t insn   = uint32_t(std::stoul(insn_text.substr(1, insn_text.size() - 2), nullptr, 16));
    bool     vector = is_vector(insn);
    size_t   prog   = trace.program.size();
    if (vector) {
      ncv::Request r;
      unsigned     funct3    = (insn >> 12) & 7;
      unsigned     rs1       = (insn >> 15) & 31;
      unsigned     rs2       = (insn >> 20) & 31;
      bool         fp_scalar = (insn & 0x7f) == 0x57 && funct3 == 5;
      r.insn      = insn;
      r.rs1       = fp_scalar ? freg[rs1] : xreg[rs1];
      r.rs2       = xreg[rs2];
      r.vtype.raw = vtype;
      r.vl        = vl;
      r.frm       = frm;
      r.vxrm      = vxrm;
      trace.program.push_back(r);
    }

    // Register and memory writes of this instruction
    std::vector<std::string> tokens;
    std::string              token;
    while (in >> token) tokens.push_back(token);
    for (size_t k = 0; k + 1 < tokens.size(); k++) {
      const std::string &name  = tokens[k];
      const std::string &value = tokens[k + 1];
      if (value.compare(0, 2, "0x") != 0) continue;
      if (name == "mem") {
        if (k + 2 < tokens.size() && tokens[k + 2].compare(0, 2, "0x") == 0) {
          uint64_t    address = std::stoull(value, nullptr, 16);
          std::string data    = tokens[k + 2].substr(2);
          unsigned    bytes   = unsigned(data.size() / 2);
          for (unsigned b = 0; b < bytes; b++) {
            uint8_t byte = uint8_t(std::stoul(data.substr(data.size() - 2 * (b + 1), 2), nullptr, 16));
            trace.stores[address + b] = byte;
            if (!vector) trace.scalar_stores[address + b] = byte;
          }
          k += 2;
        }
        continue;
      }
      if (name.size() >= 2 && name[0] == 'x' && isdigit(name[1])) {
        xreg[std::stoul(name.substr(1))] = std::stoull(value, nullptr, 16);
        if (vector) trace.scalars[prog] = xreg[std::stoul(name.substr(1))];
      } else if (name.size() >= 2 && name[0] == 'f' && isdigit(name[1])) {
        freg[std::stoul(name.substr(1))] = std::stoull(value, nullptr, 16);
        if (vector) trace.scalars[prog] = freg[std::stoul(name.substr(1))];
      } else if (name == "c3104_vl") {
        vl = std::stoull(value, nullptr, 16);
      } else if (name == "c3105_vtype") {
        vtype = std::stoull(value, nullptr, 16);
      } else if (name == "c2_frm") {
        frm = unsigned(std::stoul(value, nullptr, 16));
      } else if (name == "c10_vxrm") {
        vxrm = unsigned(std::stoul(value, nullptr, 16));
      } else if (vector && name.size() >= 2 && name[0] == 'v' && isdigit(name[1])) {
        VectorWrite write;
        write.reg = unsigned(std::stoul(name.substr(1)));
        if (!parse_register_bytes(value, write.bytes)) {
          error = "unparsed register value: " + line;
          return false;
        }
        trace.writes[prog].push_back(write);
      }
    }

    // A fault-only-first load that trimmed vl shows the new vl on its own
    // line and writes no vl CSR
    bool first_only = (insn & 0x7f) == 0x07 && ((insn >> 26) & 3) == 0 && ((insn >> 20) & 31) == 0x10;
    for (const std::string &field : tokens) {
      bool length = field.size() > 1 && field[0] == 'l' &&
                    field.find_first_not_of("0123456789", 1) == std::string::npos;
      if (vector && first_only && length) vl = std::stoull(field.substr(1));
    }

    // The kernel signals its end through a store of 1 to tohost
    if (!vector && (insn & 0x7f) == 0x23 && tokens.size() >= 3 &&
        tokens[tokens.size() - 1] == "0x0000000000000001") {
      uint64_t address = std::stoull(tokens[tokens.size() - 2], nullptr, 16);
      for (unsigned b = 0; b < 8; b++) {
        trace.scalar_stores.erase(address + b);
        trace.stores.erase(address + b);
      }
      ended = true;
      break;
    }
  }
  if (!ended || lines == 0 || trace.program.empty()) {
    error = "Spike log has no end of kernel or no vector instruction";
    return false;
  }
  return true;
}

bool compare_with_spike(const SpikeTrace &trace, size_t prog, const ncv::Model &model,
                        const ncv::Completion &completion, std::string &error) {
  auto scalar = trace.scalars.find(prog);
  if (scalar != trace.scalars.end() &&
      !(completion.has_scalar && completion.scalar == scalar->second)) {
    error = "scalar result differs from Spike at program index " + std::to_string(prog);
    return false;
  }
  auto it = trace.writes.find(prog);
  if (it == trace.writes.end()) return true;
  for (const VectorWrite &write : it->second)
    for (unsigned k = 0; k < ncv::kVlenb; k++)
      if (!model.byte_matches(write.reg, k, write.bytes[k])) {
        error = "model v" + std::to_string(write.reg) + " byte " + std::to_string(k) +
                " differs from Spike after program index " + std::to_string(prog);
        return false;
      }
  return true;
}

#ifndef NCV_SPIKE_MODEL_ONLY

// ----------------------------------------------------------------------------
// Replay on the unit
// ----------------------------------------------------------------------------

bool run_spike_trace(Harness &h, const std::string &prefix) {
  SpikeTrace  trace;
  std::string error;
  if (!parse_spike(prefix, trace, error)) {
    h.checker.fail(0, error);
    return false;
  }
  std::printf("Spike log: %zu vector instructions\n", trace.program.size());

  // Memory of the kernel, identity mapped, with its scalar stores applied
  for (const Segment &segment : trace.segments) {
    uint64_t base = segment.vaddr & ~0xfffull;
    uint64_t end  = (segment.vaddr + segment.bytes.size() + 0xfff) & ~0xfffull;
    h.pages.map(base, base, end - base, PAGE_4K);
    h.preload(segment.vaddr, segment.bytes);
  }
  for (auto &entry : trace.scalar_stores) h.preload(entry.first, {entry.second});
  for (const ncv::Request &request : trace.program) h.program.push_back({request});

  // Spike keeps agnostic elements undisturbed and the unit writes ones, so
  // the model keeps old values and accepts both
  h.model.policy = ncv::AgnosticPolicy::Either;

  h.after_commit = [&h, &trace](size_t prog, const ncv::Completion &completion) {
    std::string mismatch;
    if (!compare_with_spike(trace, prog, h.model, completion, mismatch))
      h.checker.fail(h.cycle(), mismatch);
  };
  h.reset(8, true);
  h.checker.expect(h.wait_ready(200), h.cycle(), "dispatch ready after reset");
  h.run_until_done();
  if (!h.checker.failed()) h.final_checks();

  for (auto &entry : trace.stores) {
    auto    it    = h.model_memory.bytes.find(entry.first);
    uint8_t model = it == h.model_memory.bytes.end() ? 0 : it->second;
    if (model != entry.second) {
      h.checker.fail(h.cycle(), "model memory differs from Spike's stores");
      break;
    }
  }
  h.after_commit = nullptr;
  return !h.checker.failed();
}

#endif

}  // namespace tb
