/* ============================================================================
 * hce_model_event.c  Sticky flags and levels with uncertain timing
 * ============================================================================ */
#include <stdlib.h>
#include <string.h>
#include "hce_model_priv.h"

/* ----------------------------------------------------------------------------
 * Sticky flags
 * ----------------------------------------------------------------------------
 * Times are request order positions. An event sets the flag at one position
 * t between early and late. A read at r sees it when t <= r and no clear w
 * has t < w <= r, so a clear takes the events of its own output clock and
 * spares those of later ones. Events whose window closed before the prune
 * position are folded into one three-valued summary.
 *
 * The interrupt line lags the reads, but an event that the write of its own
 * output clock clears is seen by no read and must never reach the line. */

/* Positions of one event lie a whole clock apart */
#define POS_STEP (HCE_POS_EVENT(1) - HCE_POS_EVENT(0))

static int combine(int a, int b)
{
    if (a == HCE_YES || b == HCE_YES)
        return HCE_YES;
    if (a == HCE_MAYBE || b == HCE_MAYBE)
        return HCE_MAYBE;
    return HCE_NO;
}

/* Every position of the window is tried in turn. A clear and a read of one
 * clock have no event position between them, so a test on the window ends
 * alone would leave such a read undecided. With unseen set, an event at
 * clock itself is taken by the write of its own clock. */
static int event_state(const struct hce_event *event, int64_t clear, int64_t clock, int unseen)
{
    int64_t t;
    int any = 0, all = 1;

    for (t = event->early; t <= event->late; t += POS_STEP) {
        int seen = t <= clock && t >= clear && !(unseen && t == clock);
        any |= seen;
        all &= seen;
    }
    if (!any)
        return HCE_NO;
    if (all && !event->optional)
        return HCE_YES;
    return HCE_MAYBE;
}

void hce_flag_init(struct hce_flag *flag)
{
    free(flag->event);
    memset(flag, 0, sizeof *flag);
    flag->prune = INT64_MIN;
    flag->clear_before = INT64_MIN;
    flag->summary = HCE_NO;
}

void hce_flag_free(struct hce_flag *flag)
{
    free(flag->event);
    flag->event = NULL;
    flag->count = 0;
    flag->capacity = 0;
}

void hce_flag_event(struct hce_flag *flag, int64_t early, int64_t late, int optional)
{
    struct hce_event *last;

    if (flag->count > 0) {
        last = &flag->event[flag->count - 1];
        if (last->early == early && last->late == late) {
            last->optional &= optional;
            return;
        }
    }

    if (flag->count == flag->capacity) {
        flag->capacity = flag->capacity ? 2 * flag->capacity : 16;
        flag->event = realloc(flag->event, (size_t)flag->capacity * sizeof *flag->event);
        if (!flag->event)
            abort();
    }
    flag->event[flag->count].early = early;
    flag->event[flag->count].late = late;
    flag->event[flag->count].optional = optional;
    flag->count++;
}

void hce_flag_clear(struct hce_flag *flag, int64_t clock)
{
    if (flag->clear_count > 0 && flag->clear[flag->clear_count - 1] == clock)
        return;

    /* Older clears are superseded for every read, so only the newest are kept. */
    if (flag->clear_count == HCE_CLEAR_RING) {
        flag->clear_before = flag->clear[0];
        memmove(flag->clear, flag->clear + 1, (HCE_CLEAR_RING - 1) * sizeof flag->clear[0]);
        flag->clear_count--;
        flag->summary = HCE_NO;
    }
    flag->clear[flag->clear_count++] = clock;
}

static int64_t last_clear(const struct hce_flag *flag, int64_t clock)
{
    int64_t found = flag->clear_before;
    int i;

    for (i = 0; i < flag->clear_count; i++)
        if (flag->clear[i] <= clock)
            found = flag->clear[i];
    return found;
}

void hce_flag_prune(struct hce_flag *flag, int64_t clock)
{
    int64_t clear;
    int i, kept, cleared = 0;

    if (clock <= flag->prune)
        return;

    for (i = 0; i < flag->clear_count; i++)
        if (flag->clear[i] >= flag->prune && flag->clear[i] < clock)
            cleared = 1;
    if (cleared)
        flag->summary = HCE_NO;

    clear = last_clear(flag, clock - 1);
    kept = 0;
    for (i = 0; i < flag->count; i++) {
        struct hce_event *event = &flag->event[i];
        if (event->late < clock) {
            flag->summary = combine(flag->summary, event_state(event, clear, event->late, 0));
        } else {
            flag->event[kept++] = *event;
        }
    }
    flag->count = kept;

    kept = 0;
    for (i = 0; i < flag->clear_count; i++)
        if (flag->clear[i] >= clock)
            flag->clear[kept++] = flag->clear[i];
    flag->clear_count = kept;
    flag->clear_before = clear;
    flag->prune = clock;
}

static int flag_view(const struct hce_flag *flag, int64_t clock, int unseen)
{
    int64_t clear = last_clear(flag, clock);
    int state = HCE_NO;
    int i, cleared = 0;

    for (i = 0; i < flag->clear_count; i++)
        if (flag->clear[i] >= flag->prune && flag->clear[i] <= clock)
            cleared = 1;
    if (!cleared)
        state = flag->summary;

    for (i = 0; i < flag->count && state != HCE_YES; i++)
        state = combine(state, event_state(&flag->event[i], clear, clock, unseen));
    return state;
}

int hce_flag_state(const struct hce_flag *flag, int64_t clock)
{
    return flag_view(flag, clock, 0);
}

/* Output clock, not position */
int hce_flag_line(const struct hce_flag *flag, int64_t clock)
{
    int64_t write = HCE_POS_WRITE(clock);

    return flag_view(flag, HCE_POS_EVENT(clock), last_clear(flag, write) == write);
}

/* ----------------------------------------------------------------------------
 * Levels
 * ----------------------------------------------------------------------------
 * A transition takes the value at one clock between early and late. Reads
 * in that window may see the old or the new value. */

void hce_level_init(struct hce_level *level, uint64_t value)
{
    level->base = value;
    level->count = 0;
}

void hce_level_set(struct hce_level *level, int64_t early, int64_t late, uint64_t value)
{
    uint64_t last = level->count ? level->item[level->count - 1].value : level->base;

    if (value == last)
        return;

    if (level->count == HCE_LEVEL_DEPTH) {
        level->base = level->item[0].value;
        memmove(level->item, level->item + 1, (HCE_LEVEL_DEPTH - 1) * sizeof level->item[0]);
        level->count--;
    }
    level->item[level->count].early = early;
    level->item[level->count].late = late;
    level->item[level->count].value = value;
    level->count++;
}

uint64_t hce_level_value(const struct hce_level *level, int64_t clock, uint64_t *mask)
{
    uint64_t early = level->base;
    uint64_t settled = level->base;
    uint64_t differ = 0;
    int i;

    for (i = 0; i < level->count; i++) {
        if (level->item[i].late <= clock)
            settled = level->item[i].value;
        if (level->item[i].early <= clock)
            early = level->item[i].value;
    }
    for (i = 0; i < level->count; i++)
        if (level->item[i].early <= clock && clock < level->item[i].late)
            differ |= level->item[i].value ^ settled;

    if (mask)
        *mask = ~differ;
    return early;
}

int hce_level_decided(const struct hce_level *level, int64_t clock)
{
    int i;

    for (i = 0; i < level->count; i++)
        if (level->item[i].early <= clock && clock < level->item[i].late)
            return 0;
    return 1;
}

void hce_level_prune(struct hce_level *level, int64_t clock)
{
    int i = 0;

    while (i < level->count && level->item[i].late < clock) {
        level->base = level->item[i].value;
        i++;
    }
    if (i > 0) {
        memmove(level->item, level->item + i, (size_t)(level->count - i) * sizeof level->item[0]);
        level->count -= i;
    }
}
