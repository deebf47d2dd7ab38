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
    struct hce_sequencer *sq = seq();

    memset(sq, 0, sizeof *sq);
    sq->trigger_clock = INT64_MIN;
    sq->error_clock = INT64_MIN;
    sq->busy_until = INT64_MIN;
    hce_md->pending = 0;
    memset(&hce_md->host, 0, sizeof hce_md->host);
}

/* Flags of a sequencer change sit at an event position, or at the write
 * position of the stop that made it */
static void flag_at(int bit, int64_t position, int optional)
{
    hce_flag_event(&hce_md->status[bit], position, position, optional);
}

static int64_t clock_of(int64_t position)
{
    return position / 3;
}

/* ----------------------------------------------------------------------------
 * Bank ownership and playback levels
 * ---------------------------------------------------------------------------- */

static void bank_return(int bank, int64_t position)
{
    struct hce_sequencer *sq = seq();
    int64_t clock = clock_of(position);

    if (!sq->owned[bank])
        return;
    sq->owned[bank] = 0;
    hce_level_set(&hce_md->owned_level[bank], clock, clock, 0);
    hce_level_set(&hce_md->playing_level[bank], clock, clock, 0);
    flag_at(bank ? HCE_ST_BANK1_FREE : HCE_ST_BANK0_FREE, position, 0);
}

static void play_end(int64_t position)
{
    struct hce_sequencer *sq = seq();
    int64_t clock = clock_of(position);

    bank_return(0, position);
    bank_return(1, position);
    if (sq->state != HCE_PLAY_IDLE)
        memset(hce_md->staging, 0, sizeof hce_md->staging);
    sq->state = HCE_PLAY_IDLE;
    sq->trigger_clock = INT64_MIN;
    sq->error_clock = INT64_MIN;
    hce_level_set(&hce_md->running_level, clock, clock, 0);
    hce_level_set(&hce_md->armed_level, clock, clock, 0);
}

/* A stop keeps the group that completes inside its lead. A late group is
 * judged by its completion, the limit, not by its own earlier time. */
static void drain_group(int64_t clock)
{
    struct hce_group *group = &seq()->group;
    uint64_t lead = 4 * (uint64_t)clock + HCE_COMMIT_LEAD;

    if (group->valid && !group->draining) {
        group->draining = 1;
        if (group->done >= lead)
            group->valid = 0;
    }
}

/* Stop written at clock k. Ending running playback refuses every command
 * write for the next HCE_STOP_BUSY clocks. */
void hce_seq_stop(int64_t clock)
{
    struct hce_sequencer *sq = seq();

    if (sq->state == HCE_PLAY_RUNNING)
        sq->busy_until = clock + HCE_STOP_BUSY;
    drain_group(clock);
    play_end(HCE_POS_WRITE(clock));
}

int hce_seq_busy(int64_t clock)
{
    return clock <= seq()->busy_until;
}

/* Group of more than 12 records, an event of output clock k */
static void error_stop(int64_t clock)
{
    seq()->group.valid = 0;
    flag_at(HCE_ST_PROG_ERR, HCE_POS_EVENT(clock), 0);
    play_end(HCE_POS_EVENT(clock));
}

/* ----------------------------------------------------------------------------
 * Fetching the next group
 * ---------------------------------------------------------------------------- */

static void load_group(int64_t clock, int first)
{
    struct hce_sequencer *sq = seq();
    struct hce_group *group = &sq->group;
    int base = sq->bank * HCE_BANK_RECORDS;
    int start = sq->record;
    int last = start;
    uint64_t offset;
    uint32_t control;
    int r;

    while (last < sq->count[sq->bank] - 1
           && !(hce_md->ram[base + last].word[HCE_W_CONTROL] & HCE_C_LAST_GROUP))
        last++;

    if (last - start + 1 > HCE_GROUP_MAX) {
        group->valid = 0;
        if (first)
            sq->error_clock = (int64_t)(sq->start / 4) + HCE_FIRST_GROUP_CHECK;
        else
            error_stop(clock);
        return;
    }

    memset(group, 0, sizeof *group);
    group->valid = 1;
    group->bank = sq->bank;
    for (r = start; r <= last; r++) {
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
 * Starting playback
 * ---------------------------------------------------------------------------- */

void hce_seq_start(int64_t clock, uint64_t start)
{
    struct hce_sequencer *sq = seq();

    sq->state = HCE_PLAY_RUNNING;
    sq->start = start;
    sq->limit = start + HCE_S_MIN;
    sq->bank = 0;
    sq->record = 0;
    sq->trigger_clock = INT64_MIN;
    sq->error_clock = INT64_MIN;
    hce_level_set(&hce_md->armed_level, clock, clock, 0);
    hce_level_set(&hce_md->running_level, clock, clock, 1);
    hce_level_set(&hce_md->playing_level[0], clock, clock, 1);
    hce_level_set(&hce_md->start_level, clock, clock, start);

    load_group(clock, 1);
}

/* Trigger seen at clock k while armed: playback starts as an event of
 * output clock k + 1 with S0 = 4k */
void hce_seq_arm_trigger(int64_t clock)
{
    struct hce_sequencer *sq = seq();

    if (sq->state == HCE_PLAY_ARMED && sq->trigger_clock == INT64_MIN)
        sq->trigger_clock = clock + 1;
}

/* ----------------------------------------------------------------------------
 * Events of one output clock, ahead of the taps
 * ---------------------------------------------------------------------------- */

static int in_clock(uint64_t sample, int64_t clock)
{
    return sample / 4 == (uint64_t)clock;
}

void hce_seq_clock(int64_t clock, struct hce_commit **commit, int *count)
{
    struct hce_sequencer *sq = seq();
    struct hce_group *group = &sq->group;

    *count = 0;

    if (sq->state == HCE_PLAY_ARMED && sq->trigger_clock == clock)
        hce_seq_start(clock, 4 * (uint64_t)(clock - 1));

    if (hce_md->pending && in_clock(hce_md->host.time, clock)) {
        commit[(*count)++] = &hce_md->host;
        hce_md->pending = 0;
        hce_level_set(&hce_md->pending_level, clock, clock, 0);
        flag_at(HCE_ST_COMMIT, HCE_POS_EVENT(clock), 0);
    }

    if (group->valid && !group->late && in_clock(group->done, clock))
        commit[(*count)++] = &group->commit;
}

/* ----------------------------------------------------------------------------
 * Group completion and the first-group check, after the taps
 * ---------------------------------------------------------------------------- */

void hce_seq_after_clock(int64_t clock)
{
    struct hce_sequencer *sq = seq();
    struct hce_group *group = &sq->group;
    int64_t position = HCE_POS_EVENT(clock);
    int bank, other;

    if (sq->state == HCE_PLAY_RUNNING && sq->error_clock == clock) {
        error_stop(clock);
        return;
    }

    if (!group->valid || !in_clock(group->done, clock))
        return;

    if (group->late)
        flag_at(HCE_ST_LATE, position, 0);
    else
        flag_at(HCE_ST_COMMIT, position, 0);
    group->valid = 0;
    if (group->draining)
        return;

    bank = group->bank;
    other = 1 - bank;
    if (group->end_of_bank || group->last_scenario)
        bank_return(bank, position);

    if (group->last_scenario) {
        flag_at(HCE_ST_PLAY_END, position, 0);
        play_end(position);
        return;
    }

    if (group->end_of_bank) {
        if (sq->owned[other] && 4 * (uint64_t)sq->arm_clock[other] + HCE_COMMIT_LEAD <= group->done) {
            sq->bank = other;
            sq->record = 0;
            hce_level_set(&hce_md->playing_level[other], clock, clock, 1);
        } else {
            flag_at(HCE_ST_UNDERRUN, position, 0);
            play_end(position);
            return;
        }
    }

    load_group(clock, 0);
}
