// Coverage census of the shipped build

#include <memory>

#include "Vtsd_top.h"
#include "verilated.h"
#include "verilated_cov.h"

// Write every coverage point of the design with a count of zero. The model is built and
// never clocked, so code that no test reaches still counts against the merged figures.
int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);
    const std::unique_ptr<Vtsd_top> top{new Vtsd_top{context.get()}};

    context->coveragep()->write(context->coverageFilename());
    top->final();
    return 0;
}
