// ============================================================================
// ncv_cov_dump.cpp
// Writes one coverage file per simulator run
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

namespace {

std::string plusarg(VerilatedContext *context, const std::string &name) {
  std::string prefix = name + "=";
  std::string match  = context->commandArgsPlusMatch(prefix.c_str());
  return match.size() > prefix.size() ? match.substr(prefix.size() + 1) : "";
}

std::string base_name(const std::string &path) {
  size_t slash = path.find_last_of('/');
  return slash == std::string::npos ? path : path.substr(slash + 1);
}

}  // namespace

// File name is TEST[_TRACE][_waw][_whN]_sSEED.dat, which dv/coverage/coverage.py derives
// again from the same plusargs of each row of the test table.
extern "C" void ncv_cov_write() {
  VerilatedContext *context = Verilated::threadContextp();
  const char       *folder  = std::getenv("NCV_COV_DIR");
  if (folder == nullptr || *folder == '\0') {
    std::fprintf(stderr, "ncv_cov_write: NCV_COV_DIR is not set, no coverage written\n");
    return;
  }

  std::string name  = plusarg(context, "test");
  std::string trace = plusarg(context, "trace");
  std::string seed  = plusarg(context, "seed");
  std::string hold  = plusarg(context, "w_hold");
  if (name.empty()) name = "none";
  if (!trace.empty()) name += "_" + base_name(trace);
  if (!std::string(context->commandArgsPlusMatch("w_after_aw")).empty()) name += "_waw";
  if (!hold.empty()) name += "_wh" + hold;
  name += "_s" + (seed.empty() ? std::string("1") : seed);

  std::string path = std::string(folder) + "/" + name + ".dat";
  context->coveragep()->write(path);
}
