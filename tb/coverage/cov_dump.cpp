// Linked into the coverage builds only: writes each model's Verilator coverage
// data when the model is torn down, or at exit() while it still lives, because
// the tests' own main() never writes it (and must not depend on a coverage build).
#include <cstdio>
#include <cstdlib>
#include <mutex>
#include <set>
#include <string>
#include <sys/stat.h>

#include "verilated.h"
#include "verilated_cov.h"

// The linker (--wrap) routes the base-class constructor and destructor of every
// model's symbol table through these, so no test source changes.
extern "C" void __real__ZN13VerilatedSymsC2EP16VerilatedContext(VerilatedSyms* syms, VerilatedContext* ctx);
extern "C" void __real__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms);

namespace {

std::mutex g_mutex;
std::set<VerilatedContext*> g_live;  // contexts with a model whose counters still exist
bool g_exit_registered = false;

bool file_exists(const std::string& name) {
  struct stat info;
  return stat(name.c_str(), &info) == 0;
}

// A run may start the same binary twice with one file name: never overwrite.
std::string fresh_name(const std::string& base) {
  if (!file_exists(base)) return base;
  for (int copy = 2;; ++copy) {
    const std::string name = base + "." + std::to_string(copy);
    if (!file_exists(name)) return name;
  }
}

// The counters live in the model; once it is gone its points must not be read
// again, so the context forgets them after each write.
void write_and_forget(VerilatedContext* ctx) {
  ctx->coveragep()->write(fresh_name(ctx->coverageFilename()));
  ctx->coveragep()->clear();
}

void write_at_exit() {
  std::lock_guard<std::mutex> lock(g_mutex);
  for (VerilatedContext* ctx : g_live) write_and_forget(ctx);
  g_live.clear();
}

}  // namespace

extern "C" void __wrap__ZN13VerilatedSymsC2EP16VerilatedContext(VerilatedSyms* syms, VerilatedContext* ctx) {
  __real__ZN13VerilatedSymsC2EP16VerilatedContext(syms, ctx);
  std::lock_guard<std::mutex> lock(g_mutex);
  g_live.insert(syms->_vm_contextp__);
  if (!g_exit_registered) {
    std::atexit(write_at_exit);
    g_exit_registered = true;
  }
}

// Runs after the derived symbol table's members are destroyed but before its
// storage is freed; the counters are plain integers and still hold their values.
extern "C" void __wrap__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms) {
  {
    std::lock_guard<std::mutex> lock(g_mutex);
    VerilatedContext* ctx = syms->_vm_contextp__;
    if (g_live.erase(ctx) != 0) write_and_forget(ctx);
  }
  __real__ZN13VerilatedSymsD2Ev(syms);
}
