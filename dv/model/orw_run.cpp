#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "orw_expect.h"
#include "orw_model.h"
#include "orw_workload.h"

namespace {

void usage() {
  std::fprintf(stderr, "usage: orw_run (--mix IMAGE_DIR | --containment IMAGE_DIR | --image FILE) [--seed N] [--dump FILE] [--verbose] [--trace]\n");
  std::exit(2);
}

}  // namespace

int main(int argc, char **argv) {
  std::string mix_dir, image, dump;
  uint32_t seed = 1;
  bool verbose = false;
  bool trace = false;
  bool containment = false;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    auto value = [&]() -> std::string {
      if (index + 1 >= argc) usage();
      return argv[++index];
    };
    if (arg == "--mix") mix_dir = value();
    else if (arg == "--containment") {
      mix_dir = value();
      containment = true;
    }
    else if (arg == "--image") image = value();
    else if (arg == "--seed") seed = static_cast<uint32_t>(std::stoul(value(), nullptr, 0));
    else if (arg == "--dump") dump = value();
    else if (arg == "--verbose") verbose = true;
    else if (arg == "--trace") trace = true;
    else usage();
  }
  if (mix_dir.empty() == image.empty()) usage();

  orw::Workload workload;
  std::string error;
  const bool loaded = !mix_dir.empty()
                          ? containment ? orw::build_containment(mix_dir, seed, &workload, &error)
                                        : orw::build_mix(mix_dir, seed, &workload, &error)
                          : orw::load_image(image, &workload, &error);
  if (!loaded) {
    std::fprintf(stderr, "error: %s\n", error.c_str());
    return 1;
  }
  orw::Model model(workload);
  model.trace = trace;
  if (!model.run(50000000, &error)) {
    std::fprintf(stderr, "error: %s\n", error.c_str());
    return 1;
  }

  uint64_t switches = 0, yields = 0;
  uint32_t most_groups = 0;
  for (const auto &warp : model.warps) {
    switches += warp.switches;
    yields += warp.yields;
    if (warp.most_groups > most_groups) most_groups = warp.most_groups;
  }
  std::printf("model: %llu warp-instructions, %zu exits, %zu trap records, %llu switches, %llu of them yields, at "
              "most %u groups in a warp\n",
              static_cast<unsigned long long>(model.total_steps), model.exits.size(), model.traps.size(),
              static_cast<unsigned long long>(switches), static_cast<unsigned long long>(yields), most_groups);
  if (workload.quantum_write_at >= 0)
    std::printf("model: the model keeps no cycles, so it takes the YIELD_QUANTUM write (%08x) to come after the "
                "launches that found their slots free and before those that waited\n", workload.quantum_write_value);
  if (verbose) {
    for (const auto &record : model.traps)
      std::printf("trap warp %u cta %u pc %08x cause %u (%s) mask %08x\n", record.warp, record.cta, record.pc,
                  record.cause, orw::cause_name(static_cast<uint8_t>(record.cause)), record.mask);
  }
  const int failures = orw::check_expectations(workload, model);
  if (!dump.empty()) orw::write_kernel_dump(workload, model.memory, dump);
  if (failures) {
    std::printf("FAIL: %d expectation(s) not met\n", failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
