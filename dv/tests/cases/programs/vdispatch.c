/* Virtual dispatch over a mixed array of shapes */
#include "workload.h"

#define SHAPES 48
#define ROUNDS 60
#define SEED 0x5ca1ab1eu

enum kind { CIRCLE, SQUARE, RECTANGLE, TRIANGLE, HEXAGON, KINDS };

struct shape;

struct shape_methods {
    int32_t (*area)(const struct shape *);
    int32_t (*perimeter)(const struct shape *);
    void (*grow)(struct shape *, int32_t);
};

struct shape {
    const struct shape_methods *methods;
    enum kind kind;
    int32_t width;
    int32_t height;
};

/* Integer approximations, pi as 355/113 */
__attribute__((noinline)) static int32_t circle_area(const struct shape *shape)
{
    return shape->width * shape->width * 355 / 113;
}

__attribute__((noinline)) static int32_t circle_perimeter(const struct shape *shape)
{
    return 2 * shape->width * 355 / 113;
}

__attribute__((noinline)) static void circle_grow(struct shape *shape, int32_t step)
{
    shape->width += step;
}

__attribute__((noinline)) static int32_t square_area(const struct shape *shape)
{
    return shape->width * shape->width;
}

__attribute__((noinline)) static int32_t square_perimeter(const struct shape *shape)
{
    return 4 * shape->width;
}

__attribute__((noinline)) static int32_t rectangle_area(const struct shape *shape)
{
    return shape->width * shape->height;
}

__attribute__((noinline)) static int32_t rectangle_perimeter(const struct shape *shape)
{
    return 2 * (shape->width + shape->height);
}

__attribute__((noinline)) static void rectangle_grow(struct shape *shape, int32_t step)
{
    shape->width += step;
    shape->height += step / 2;
}

__attribute__((noinline)) static int32_t triangle_area(const struct shape *shape)
{
    return shape->width * shape->height / 2;
}

/* Right triangle, with the hypotenuse rounded down */
__attribute__((noinline)) static int32_t triangle_perimeter(const struct shape *shape)
{
    int32_t square = shape->width * shape->width + shape->height * shape->height;
    int32_t root = shape->width > shape->height ? shape->width : shape->height;
    while ((root + 1) * (root + 1) <= square)
        root++;
    return shape->width + shape->height + root;
}

__attribute__((noinline)) static int32_t hexagon_area(const struct shape *shape)
{
    return shape->width * shape->width * 2598 / 1000;
}

__attribute__((noinline)) static int32_t hexagon_perimeter(const struct shape *shape)
{
    return 6 * shape->width;
}

/* Squares share the circle's grow, triangles the rectangle's */
static const struct shape_methods circle_methods = {circle_area, circle_perimeter, circle_grow};
static const struct shape_methods square_methods = {square_area, square_perimeter, circle_grow};
static const struct shape_methods rectangle_methods = {rectangle_area, rectangle_perimeter, rectangle_grow};
static const struct shape_methods triangle_methods = {triangle_area, triangle_perimeter, rectangle_grow};
static const struct shape_methods hexagon_methods = {hexagon_area, hexagon_perimeter, circle_grow};

static const struct shape_methods *const methods_of[KINDS] = {
    &circle_methods, &square_methods, &rectangle_methods, &triangle_methods, &hexagon_methods
};

static const enum kind pattern[8] = {CIRCLE, SQUARE, SQUARE, TRIANGLE, RECTANGLE, CIRCLE, HEXAGON, SQUARE};

static struct shape shapes[SHAPES];

/* The same sums without the method tables */
static int32_t reference_area(const struct shape *shape)
{
    int32_t width = shape->width;
    int32_t height = shape->height;
    if (shape->kind == CIRCLE)
        return width * width * 355 / 113;
    if (shape->kind == SQUARE)
        return width * width;
    if (shape->kind == RECTANGLE)
        return width * height;
    if (shape->kind == TRIANGLE)
        return width * height / 2;
    return width * width * 2598 / 1000;
}

static int32_t reference_perimeter(const struct shape *shape)
{
    int32_t width = shape->width;
    int32_t height = shape->height;
    if (shape->kind == CIRCLE)
        return 2 * width * 355 / 113;
    if (shape->kind == SQUARE)
        return 4 * width;
    if (shape->kind == RECTANGLE)
        return 2 * (width + height);
    if (shape->kind == TRIANGLE) {
        int32_t root = 0;
        while ((root + 1) * (root + 1) <= width * width + height * height)
            root++;
        return width + height + root;
    }
    return 6 * width;
}

int main(void)
{
    uint32_t seed = SEED;
    int64_t total = 0;
    int64_t expected = 0;

    /* A repeating kind pattern with about one shape in eight replaced at random */
    for (int i = 0; i < SHAPES; i++) {
        uint32_t random = next_random(&seed);
        enum kind kind = (random & 7) == 0 ? (enum kind)((random >> 3) % KINDS) : pattern[i % 8];
        shapes[i].kind = kind;
        shapes[i].methods = methods_of[kind];
        shapes[i].width = 2 + (int32_t)((random >> 6) % 9);
        shapes[i].height = 2 + (int32_t)((random >> 10) % 9);
    }

    for (int round = 0; round < ROUNDS; round++) {
        for (int i = 0; i < SHAPES; i++) {
            struct shape *shape = &shapes[i];
            total += shape->methods->area(shape);
            if ((i & 3) == (round & 3))
                total += shape->methods->perimeter(shape);
        }

        /* Every fifth round grows a quarter of the shapes */
        if (round % 5 == 4)
            for (int i = round & 3; i < SHAPES; i += 4)
                shapes[i].methods->grow(&shapes[i], 1 + (round & 1));
    }

    /* Replay the same sequence on fresh shapes without dispatch */
    seed = SEED;
    for (int i = 0; i < SHAPES; i++) {
        uint32_t random = next_random(&seed);
        enum kind kind = (random & 7) == 0 ? (enum kind)((random >> 3) % KINDS) : pattern[i % 8];
        shapes[i].kind = kind;
        shapes[i].width = 2 + (int32_t)((random >> 6) % 9);
        shapes[i].height = 2 + (int32_t)((random >> 10) % 9);
    }
    for (int round = 0; round < ROUNDS; round++) {
        for (int i = 0; i < SHAPES; i++) {
            expected += reference_area(&shapes[i]);
            if ((i & 3) == (round & 3))
                expected += reference_perimeter(&shapes[i]);
        }
        if (round % 5 == 4)
            for (int i = round & 3; i < SHAPES; i += 4) {
                int32_t step = 1 + (round & 1);
                shapes[i].width += step;
                if (shapes[i].kind == RECTANGLE || shapes[i].kind == TRIANGLE)
                    shapes[i].height += step / 2;
            }
    }

    return total != expected;
}
