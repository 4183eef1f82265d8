#ifndef BFEC_CHECK_H
#define BFEC_CHECK_H

#include <stdio.h>

/* Counted checks of the model's test programs; the first failures are printed. */
#ifndef CHECK_PRINT_LIMIT
#define CHECK_PRINT_LIMIT 30
#endif

static long checks;
static long failures;

#define CHECK(cond, ...)                                    \
    do {                                                    \
        checks++;                                           \
        if (!(cond)) {                                      \
            failures++;                                     \
            if (failures < CHECK_PRINT_LIMIT) {             \
                printf("FAIL %s:%d: ", __FILE__, __LINE__); \
                printf(__VA_ARGS__);                        \
                printf("\n");                               \
            }                                               \
        }                                                   \
    } while (0)

#endif
