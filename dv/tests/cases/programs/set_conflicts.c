// Column walks over rows one L1 set apart, so that lines are evicted dirty and fetched again

#include "programs.h"

#define ROWS 12
#define ROW_WORDS 1024

static uint64_t grid[ROWS][ROW_WORDS] __attribute__((aligned(64)));
static uint64_t column_sums[32];

int main(void)
{
    int errors = 0;

    // Update one doubleword per line down each column, three times over
    for (unsigned pass = 0; pass < 3; pass++) {
        for (unsigned column = 0; column < 32; column++) {
            for (unsigned row = 0; row < ROWS; row++)
                grid[row][column * 8 + pass] += (uint64_t)(row + 1) * (column + 7) + pass;
        }
    }

    // Sum each column and check it against the closed form
    for (unsigned column = 0; column < 32; column++) {
        uint64_t sum = 0;
        for (unsigned row = 0; row < ROWS; row++) {
            for (unsigned pass = 0; pass < 3; pass++)
                sum += grid[row][column * 8 + pass];
        }
        column_sums[column] = sum;
        errors += sum != 3 * 78 * (uint64_t)(column + 7) + ROWS * 3;
    }
    return errors;
}
