// Fusion pairs across windows, blocks and pages, layout 3
#define LAYOUT_SEED 23757
#include "harness.h"
#include "fusion_stress.h"
