// Test runner
#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <cstdio>
#include <cstring>
#include <exception>
#include <memory>
#include <string>

#include "bench.h"
#include "cluster_bench.h"
#include "program.h"
#include "tests.h"
#include "xlate_env.h"

namespace {

void usage() {
  std::printf("usage: rdl_tb TEST [--seed N] [--address-slots 2] [--shapes FIRST COUNT] [verilator plusargs]\n");
  std::printf("       rdl_tb kernel --trace FILE [--name NAME] [--seed N] [--xlate sv39|sv48]\n");
  std::printf("tests:");
  for (const rdl::TestEntry& entry : rdl::testList()) {
    std::printf(" %s", entry.name);
  }
  for (const rdl::ClusterTestEntry& entry : rdl::clusterTestList()) {
    std::printf(" %s", entry.name);
  }
  for (const rdl::ClusterTestEntry& entry : rdl::starveClusterTests()) {
    std::printf(" %s", entry.name);
  }
  for (const rdl::ClusterTestEntry& entry : rdl::drainClusterTests()) {
    std::printf(" %s", entry.name);
  }
  for (const rdl::ClusterTestEntry& entry : rdl::pipe2ClusterTests()) {
    std::printf(" %s", entry.name);
  }
  std::printf("\n");
}

const rdl::ClusterTestEntry* findCluster(const std::string& name) {
  for (const rdl::ClusterTestEntry& entry : rdl::clusterTestList()) {
    if (name == entry.name) {
      return &entry;
    }
  }
  for (const rdl::ClusterTestEntry& entry : rdl::starveClusterTests()) {
    if (name == entry.name) {
      return &entry;
    }
  }
  for (const rdl::ClusterTestEntry& entry : rdl::drainClusterTests()) {
    if (name == entry.name) {
      return &entry;
    }
  }
  for (const rdl::ClusterTestEntry& entry : rdl::pipe2ClusterTests()) {
    if (name == entry.name) {
      return &entry;
    }
  }
  return nullptr;
}

// Write coverage while the models still exist, because each model owns its counters
void saveCoverage(VerilatedContext& context, uint64_t part) {
#if VM_COVERAGE
  if (context.commandArgsPlusMatch("verilator+coverage+file+")[0] == '\0') {
    return;
  }
  std::string file = context.coverageFilename();
  if (part > 0) {
    if (file.size() > 4 && file.compare(file.size() - 4, 4, ".dat") == 0) {
      file.resize(file.size() - 4);
    }
    file += ".part" + std::to_string(part) + ".dat";
  }
  context.coveragep()->write(file);
#else
  (void)context;
  (void)part;
#endif
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string test;
  std::string trace_path;
  std::string kernel_name;
  std::string display_name;
  std::string xlate;
  rdl::TestOptions options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--seed" && i + 1 < argc) {
      options.seed = std::stoull(argv[++i]);
    } else if (arg == "--trace" && i + 1 < argc) {
      trace_path = argv[++i];
    } else if (arg == "--as" && i + 1 < argc) {
      display_name = argv[++i];
    } else if (arg == "--xlate" && i + 1 < argc) {
      xlate = argv[++i];
    } else if (arg == "--name" && i + 1 < argc) {
      kernel_name = argv[++i];
    } else if (arg == "--log-ports" && i + 2 < argc) {
      options.log_from = std::stoull(argv[++i]);
      options.log_to = std::stoull(argv[++i]);
    } else if (arg == "--shapes" && i + 2 < argc) {
      options.shape_first = std::stoi(argv[++i]);
      options.shape_count = std::stoi(argv[++i]);
    } else if (arg == "--status-grace" && i + 1 < argc) {
      options.status_grace = std::stoull(argv[++i]);
    } else if (arg == "--address-slots" && i + 1 < argc) {
      options.address_slots = std::stoi(argv[++i]);
    } else if (arg == "--clean-upgrades") {
      options.clean_upgrades = true;
    } else if (arg == "--continue-on-assert") {
      options.stop_on_assert = false;
    } else if (arg == "--list") {
      usage();
      return 0;
    } else if (arg[0] != '+' && test.empty()) {
      test = arg;
    }
  }
  if (test.empty()) {
    usage();
    return 2;
  }

  std::string full_name;
  bool passed = false;
  std::string reason;
  try {
    if (test == "kernel") {
      rdl::Trace trace;
      trace.name = kernel_name.empty() ? "trace" : kernel_name;
      full_name = "kernel_" + trace.name;
      std::string error = trace_path.empty() ? "no --trace given" : rdl::readTrace(trace_path, trace);
      if (!error.empty()) {
        reason = error;
      } else if (!xlate.empty()) {
        // Translated run in basic mode, on a remapped copy of the trace
        full_name += "_" + xlate;
        rdl::Trace moved;
        rdl::KernelMap map;
        uint8_t mode = xlate == "sv48" ? rdl::SATP_SV48 : rdl::SATP_SV39;
        reason = xlate != "sv39" && xlate != "sv48" ? "unknown --xlate " + xlate
                                                     : rdl::remapTrace(trace, mode, options.seed, moved, map);
        if (reason.empty()) {
          rdl::Bench bench(full_name, options.seed, moved.memory, context.get());
          bench.setStopOnAssert(options.stop_on_assert);
          bench.setPortLog(options.log_from, options.log_to);
          passed = rdl::runTranslatedKernel(bench, moved, map, 1);
          reason = bench.failure();
          saveCoverage(*context, 0);
        }
      } else {
        // Each predictor mode runs with the load pipe on, then off, each run on a fresh bench and
        // context, because the kernel changes memory
        passed = true;
        for (uint64_t run = 0; run < 6 && passed; ++run) {
          uint64_t mode = run / 2;
          bool load_pipe = run % 2 == 0;
          if (run > 0) {
            context = std::make_unique<VerilatedContext>();
            context->commandArgs(argc, argv);
            context->fatalOnError(false);
          }
          rdl::Bench bench(full_name, options.seed, trace.memory, context.get());
          bench.setStopOnAssert(options.stop_on_assert);
          bench.setPortLog(options.log_from, options.log_to);
          passed = rdl::runKernel(bench, trace, mode, load_pipe);
          reason = bench.failure();
          saveCoverage(*context, run);
          if (context->gotError() && reason.empty()) {
            passed = false;
            reason = "assertion failed in the design (run went on, no other check failed)";
          }
        }
      }
    } else if (const rdl::ClusterTestEntry* cluster = findCluster(test)) {
      full_name = display_name.empty() ? test : display_name;
      std::printf("[%s] seed %lu\n", test.c_str(), static_cast<unsigned long>(options.seed));
      rdl::ClusterBench bench(full_name, options.seed, cluster->cores, context.get());
      bench.setStopOnAssert(options.stop_on_assert);
      for (int index = 0; index < bench.cores(); ++index) {
        bench.core(index).limitAddressSlots(options.address_slots);
      }
      passed = cluster->run(bench, options);
      reason = bench.failure();
      saveCoverage(*context, 0);
    } else {
      const rdl::TestEntry* entry = nullptr;
      for (const rdl::TestEntry& candidate : rdl::testList()) {
        if (test == candidate.name) {
          entry = &candidate;
        }
      }
      full_name = display_name.empty() ? test : display_name;
      if (entry == nullptr) {
        reason = "unknown test";
      } else {
        std::printf("[%s] seed %lu\n", test.c_str(), static_cast<unsigned long>(options.seed));
        rdl::Bench bench(full_name, options.seed, rdl::Memory(rdl::Memory::Fill::kHash), context.get());
        bench.setStopOnAssert(options.stop_on_assert);
        if (options.clean_upgrades) {
          bench.l2().forceCleanUpgrades();
        }
        bench.setPortLog(options.log_from, options.log_to);
        bench.setStatusGrace(options.status_grace);
        bench.core().limitAddressSlots(options.address_slots);
        passed = entry->run(bench, options);
        reason = bench.failure();
        saveCoverage(*context, 0);
      }
    }
  } catch (const std::exception& error) {
    passed = false;
    reason = std::string("harness exception: ") + error.what();
  }

  // An assertion in the design counts as a failure even when the run went on
  if (context->gotError()) {
    passed = false;
    if (reason.empty()) {
      reason = "assertion failed in the design (run went on, no other check failed)";
    }
  }
  if (passed && !reason.empty()) {
    passed = false;
  }
  if (!passed && reason.empty()) {
    reason = "test stopped without a result";
  }
  if (passed) {
    std::printf("TEST top.%s PASS\n", full_name.c_str());
  } else {
    std::printf("TEST top.%s FAIL %s\n", full_name.c_str(), reason.c_str());
  }
  std::fflush(stdout);
  return passed ? 0 : 1;
}
