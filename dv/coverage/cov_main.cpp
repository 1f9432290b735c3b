// Simulation main for coverage builds that writes one data file per run.
#include "verilated.h"

#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <unistd.h>

#define OVF_STRING(text) #text
#define OVF_NAME(top) OVF_STRING(top)
#define OVF_HEADER(top) OVF_STRING(top.h)
#include OVF_HEADER(OVF_COV_TOP)

int main(int argc, char** argv) {
  // Runs of one testbench share a folder, so every run takes a fresh name
  const char* dir = std::getenv("OVF_COV_DIR");
  if (dir == nullptr || *dir == '\0') {
    std::fprintf(stderr, "FAIL OVF_COV_DIR is not set\n");
    return 1;
  }
  std::string name = std::string(dir) + "/" + OVF_NAME(OVF_COV_TOP) + "-XXXXXX.dat";
  const int fd = mkstemps(&name[0], 4);
  if (fd < 0) {
    std::fprintf(stderr, "FAIL cannot create a file in %s\n", dir);
    return 1;
  }
  close(fd);

  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<OVF_COV_TOP> top{new OVF_COV_TOP{context.get(), ""}};

  // EVENT LOOP
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }

  top->final();
  context->coveragep()->write(name);
  context->statsPrintSummary();
  return 0;
}
