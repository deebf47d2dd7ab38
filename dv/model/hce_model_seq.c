/* ============================================================================
 * hce_model_seq.c  Host commits and scenario playback
 * ============================================================================ */
#include <string.h>
#include "hce_model_priv.h"

static struct hce_sequencer *seq(void)
{
    return &hce_md->seq;
}

void hce_seq_reset(void)
{
    memset(&hce_md->seq, 0, sizeof hce_md->seq);
    hce_md->pending = 0;
    memset(&hce_md->host, 0, sizeof hce_md->host);
}

/* ----------------------------------------------------------------------------
 * Commits taking effect in one clock
 * ---------------------------------------------------------------------------- */

static int in_clock(uint64_t sample, int64_t clock)
{
    return sample / 4 == (uint64_t)clock;
}

void hce_seq_clock(int64_t clock, struct hce_commit **commit, int *count)
{
    struct hce_group *group = &seq()->group;

    *count = 0;

    if (hce_md->pending && in_clock(hce_md->host.time, clock)) {
        commit[(*count)++] = &hce_md->host;
        hce_md->pending = 0;
        hce_level_set(&hce_md->pending_level, clock, clock + HCE_WINDOW_GROUP, 0);
        hce_status_event(HCE_ST_COMMIT, clock, clock + HCE_WINDOW_GROUP, 0);
    }

    if (group->valid && !group->late && in_clock(group->done, clock))
        commit[(*count)++] = &group->commit;
}

/* ----------------------------------------------------------------------------
 * Bank ownership and playback levels
 * ---------------------------------------------------------------------------- */

static void bank_return(int bank, int64_t early, int64_t late)
{
    struct hce_sequencer *sq = seq();

    if (!sq->owned[bank])
        return;
    sq->owned[bank] = 0;
    hce_level_set(&hce_md->owned_level[bank], early, late, 0);
    hce_level_set(&hce_md->playing_level[bank], early, late, 0);
    hce_status_event(bank ? HCE_ST_BANK1_FREE : HCE_ST_BANK0_FREE, early, late, 0);
}

static void play_end(int64_t early, int64_t late)
{
    bank_return(0, early, late);
    bank_return(1, early, late);
    seq()->state = HCE_PLAY_IDLE;
    hce_level_set(&hce_md->running_level, early, late, 0);
    hce_level_set(&hce_md->armed_level, early, late, 0);
}

void hce_seq_stop(int64_t clock, int error)
{
    struct hce_sequencer *sq = seq();
    struct hce_group *group = &sq->group;
    uint64_t lead = 4 * (uint64_t)clock + HCE_COMMIT_LEAD;
    int64_t late = clock + HCE_WINDOW_STOP;

    if (error)
        hce_status_event(HCE_ST_PROG_ERR, clock, late, 0);

    /* A group inside the lead still takes effect. A late group whose own
     * time is inside the lead but whose completion is not may or may not
     * report LATE, because the rule can be read against either sample. */
    if (group->valid && !group->draining) {
        group->draining = 1;
        if (group->done >= lead) {
            group->valid = group->late && group->time < lead;
            group->late_optional = 1;
        }
    }

    play_end(clock, late);
    bank_return(0, clock, late);
    bank_return(1, clock, late);
}

/* ----------------------------------------------------------------------------
 * Fetching the next group
 * ---------------------------------------------------------------------------- */

static void load_group(int64_t clock)
{
    struct hce_sequencer *sq = seq();
    struct hce_group *group = &sq->group;
    int base = sq->bank * HCE_BANK_RECORDS;
    int first = sq->record;
    int last = first;
    uint64_t offset;
    uint32_t control;
    int r;

    while (last < sq->count[sq->bank] - 1
           && !(hce_md->ram[base + last].word[HCE_W_CONTROL] & HCE_C_LAST_GROUP))
        last++;

    if (last - first + 1 > HCE_GROUP_MAX) {
        group->valid = 0;
        hce_seq_stop(clock, 1);
        return;
    }

    memset(group, 0, sizeof *group);
    group->valid = 1;
    group->bank = sq->bank;
    for (r = first; r <= last; r++) {
        const struct hce_record *record = &hce_md->ram[base + r];
        int tap = (int)(record->word[HCE_W_CONTROL] >> HCE_C_TAP_SHIFT & 0xFu);
        if (tap < HCE_TAPS) {
            group->commit.mask |= 1u << tap;
            group->commit.record[tap] = *record;
        }
    }

    control = hce_md->ram[base + last].word[HCE_W_CONTROL];
    offset = (uint64_t)hce_md->ram[base + last].word[HCE_W_TIME_LO]
           | (uint64_t)hce_md->ram[base + last].word[HCE_W_TIME_HI] << 32;
    group->time = sq->start + offset;
    group->late = group->time < sq->limit;
    if (group->late) {
        group->done = sq->limit;
        sq->limit += HCE_S_MIN;
    } else {
        group->done = group->time;
        sq->limit = group->time + HCE_S_MIN;
    }
    group->commit.time = group->done;
    group->end_of_bank = last == sq->count[sq->bank] - 1;
    group->last_scenario = (control & HCE_C_LAST_SCENARIO) != 0;
    sq->record = last + 1;
}

/* ----------------------------------------------------------------------------
 * Group completion
 * ---------------------------------------------------------------------------- */

void hce_seq_after_clock(int64_t clock)
{
    struct hce_sequencer *sq = seq();
    struct hce_group *group = &sq->group;
    int64_t late = clock + HCE_WINDOW_GROUP;
    int bank, other;

    if (!group->valid || !in_clock(group->done, clock))
        return;

    if (group->late)
        hce_status_event(HCE_ST_LATE, clock, late, group->late_optional);
    else
        hce_status_event(HCE_ST_COMMIT, clock, late, 0);
    group->valid = 0;
    if (group->draining)
        return;

    bank = group->bank;
    other = 1 - bank;
    if (group->end_of_bank || group->last_scenario)
        bank_return(bank, clock, late);

    if (group->last_scenario) {
        hce_status_event(HCE_ST_PLAY_END, clock, late, 0);
        play_end(clock, late);
        return;
    }

    if (group->end_of_bank) {
        if (sq->owned[other] && 4 * (uint64_t)sq->arm_clock[other] + HCE_COMMIT_LEAD <= group->done) {
            sq->bank = other;
            sq->record = 0;
            hce_level_set(&hce_md->playing_level[other], clock, late, 1);
        } else {
            hce_status_event(HCE_ST_UNDERRUN, clock, late, 0);
            play_end(clock, late);
            return;
        }
    }

    load_group(clock);
}

/* ----------------------------------------------------------------------------
 * Starting playback
 * ---------------------------------------------------------------------------- */

void hce_seq_start(int64_t clock, int64_t late, uint64_t start)
{
    struct hce_sequencer *sq = seq();

    sq->state = HCE_PLAY_RUNNING;
    sq->start = start;
    sq->limit = start + HCE_S_MIN;
    sq->bank = 0;
    sq->record = 0;
    hce_level_set(&hce_md->armed_level, clock, late, 0);
    hce_level_set(&hce_md->running_level, clock, late, 1);
    hce_level_set(&hce_md->playing_level[0], clock, late, 1);
    hce_level_set(&hce_md->start_level, clock, late, start);

    load_group(clock);
}
