// Fusion pairs across windows, blocks and pages, layout 1
#define LAYOUT_SEED 7919
#include "harness.h"
#include "fusion_stress.h"
