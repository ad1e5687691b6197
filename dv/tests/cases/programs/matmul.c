/* Integer matrix multiply */
#include "workload.h"

#define SIZE 28

static int32_t left[SIZE][SIZE];
static int32_t right[SIZE][SIZE];
static int32_t product[SIZE][SIZE];

static void multiply(void)
{
    for (int row = 0; row < SIZE; row++)
        for (int column = 0; column < SIZE; column++) {
            int32_t sum = 0;
            for (int k = 0; k < SIZE; k++)
                sum += left[row][k] * right[k][column];
            product[row][column] = sum;
        }
}

int main(void)
{
    uint32_t seed = 0x0badcafeu;
    int64_t row_sums[SIZE];

    for (int row = 0; row < SIZE; row++)
        for (int column = 0; column < SIZE; column++) {
            left[row][column] = (int32_t)(next_random(&seed) & 0xff) - 128;
            right[row][column] = (int32_t)(next_random(&seed) & 0xff) - 128;
        }

    multiply();

    /* Check (L R) 1 against L (R 1) */
    for (int k = 0; k < SIZE; k++) {
        row_sums[k] = 0;
        for (int column = 0; column < SIZE; column++)
            row_sums[k] += right[k][column];
    }
    for (int row = 0; row < SIZE; row++) {
        int64_t expected = 0;
        int64_t actual = 0;
        for (int k = 0; k < SIZE; k++)
            expected += (int64_t)left[row][k] * row_sums[k];
        for (int column = 0; column < SIZE; column++)
            actual += product[row][column];
        if (expected != actual)
            return 1;
    }
    return 0;
}
