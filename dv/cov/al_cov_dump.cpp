// DPI side of al_cov_dump
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void al_cov_write() {
  static int writes = 0;
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope->contextp();

  // AL_COV_FILE reaches testbenches that do not pass their arguments on
  std::string name = context->coverageFilename();
  const char* forced = std::getenv("AL_COV_FILE");
  if (forced && *forced) name = forced;

  // A testbench that builds one model per test calls this once per model,
  // so every later model gets a numbered file of its own.
  if (writes > 0) {
    const std::string::size_type dot = name.rfind(".dat");
    const std::string suffix = "_" + std::to_string(writes);
    if (dot == std::string::npos)
      name += suffix;
    else
      name.insert(dot, suffix);
  }
  writes++;
  context->coveragep()->write(name);

  // Drop the points once written. A testbench that keeps one context for
  // several models would otherwise write counters of deleted models later.
  context->coveragep()->clear();
}
