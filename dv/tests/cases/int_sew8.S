# =============================================================================
# int_sew8.S : integer and fixed-point instructions at SEW 8
# =============================================================================

#include "chv_test.h"
#include "int_ops.inc"

        INT_PROGRAM e8, 15
