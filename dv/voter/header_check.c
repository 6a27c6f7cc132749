/* ============================================================================
 * header_check.c : C register header against the testbench's map
 * ============================================================================
 */

#include <stdio.h>

#include "bya_voter_regs.h"

static unsigned checks;
static unsigned failures;

static void check(const char *name, unsigned long header, unsigned long testbench)
{
    checks++;
    if (header != testbench) {
        printf("header_check: %s is 0x%08lx, the testbench has 0x%08lx\n", name, header, testbench);
        failures++;
    }
}

#define HEADER_CHECK(name, value) check(#name, (unsigned long)(name), (unsigned long)(value))

int main(void)
{
#include "header_map.inc"

    printf("header_check: %u values compared, %u differ\n", checks, failures);
    return (checks == 0 || failures != 0) ? 1 : 0;
}
