// Fusion pairs across windows, blocks and pages, layout 2
#define LAYOUT_SEED 15838
#include "harness.h"
#include "fusion_stress.h"
