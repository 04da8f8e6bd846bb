#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 44
#endif

#define SEED 0x2545F4914F6CDD1DULL
#define N    INPUT_SIZE

static int16_t a[N][N];
static int16_t b[N][N];
static int32_t c[N][N];

static void matrix_fill(int16_t m[N][N], uint64_t *state)
{
    int i, j;

    for (i = 0; i < N; i++)
        for (j = 0; j < N; j++)
            m[i][j] = (int16_t)((int32_t)random_below(state, 256) - 128);
}

static void matrix_multiply(void)
{
    int i, j, k;

    for (i = 0; i < N; i++)
        for (j = 0; j < N; j++) {
            int32_t sum = 0;

            for (k = 0; k < N; k++)
                sum += a[i][k] * b[k][j];
            c[i][j] = sum;
        }
}

// one row of the product again, column by column, in the transposed order
static int row_check(int i)
{
    int j, k;

    for (j = 0; j < N; j++) {
        int32_t sum = 0;

        for (k = N - 1; k >= 0; k--)
            sum += b[k][j] * a[i][k];
        if (sum != c[i][j])
            return 0;
    }
    return 1;
}

int main(void)
{
    uint64_t state = SEED;
    uint64_t sum = 0;
    int i, j;

    matrix_fill(a, &state);
    matrix_fill(b, &state);
    matrix_multiply();

    for (i = 0; i < N; i++)
        for (j = 0; j < N; j++)
            sum = sum * 31 + (uint32_t)c[i][j];
    kernel_result = sum;
    return !(row_check(0) && row_check(N - 1));
}
