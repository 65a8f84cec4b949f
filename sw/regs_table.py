# Phobos-L2 register table

from collections import namedtuple

Field = namedtuple("Field", "name lsb width access reset text")
Register = namedtuple("Register", "name offset access text fields count stride")
Counters = namedtuple("Counters", "name base stride instances instance_name events source")
Enum = namedtuple("Enum", "name source values")

ADDR_W = 12
DATA_W = 32

# Largest build: addresses are the same in every build
MAX_BANKS = 8
CORES = 4

# Constant identification value
BLOCK_ID = 0x5042
VERSION_MAJOR = 1
VERSION_MINOR = 0

ACCESS = {
    "RO": "Read only. Writes are ignored.",
    "RW": "Read and write.",
    "W1C": "Reads the state. Writing 1 clears the bit, writing 0 has no effect.",
    "W1P": "Reads zero. Writing 1 starts the action, writing 0 has no effect.",
}


def register(name, offset, text, fields, count=1, stride=0):
    accesses = []
    for item in fields:
        if item.access not in accesses:
            accesses.append(item.access)
    return Register(name, offset, ", ".join(accesses), text, fields, count, stride)


def field(name, lsb, width, access, reset, text):
    return Field(name, lsb, width, access, reset, text)


ERROR_KINDS = Enum("pb_err_kind_e", "ERR_", [
    ("TAG_SINGLE", 1, "Correctable tag error"),
    ("TAG_DOUBLE", 2, "Uncorrectable tag error"),
    ("TAG_HARD", 3, "Correctable tag error that came back after the row was rewritten"),
    ("DATA_SINGLE", 4, "Correctable data error"),
    ("DATA_DOUBLE", 5, "Uncorrectable data error"),
    ("POISON_FILL", 6, "Poisoned line from the fabric"),
    ("LOG_DOUBLE", 7, "Uncorrectable error in a log line"),
    ("FABRIC_ID", 8, "Fabric data or completion with no live transaction"),
    ("CORE_ANSWER", 9, "Unexpected snoop answer from a core"),
    ("LOG_SHARE", 10, "Log share outside the log capacity"),
    ("WAY_MASK", 11, "Way mask with no way outside the log ways"),
])

MAINT_OPS = Enum("pb_maint_op_e", "MAINT_", [
    ("FLUSH_ALL", 1, "Write back and invalidate every line of every bank"),
    ("FLUSH_SET_WAY", 2, "Write back and invalidate one set and way of one bank"),
    ("GROW_LOG", 3, "Turn the next way into a log way in every bank"),
    ("SHRINK_LOG", 4, "Return the last log way added to normal use"),
])

IRQ_FIELDS = [field(name, value, 1, None, 0, text) for name, value, text in ERROR_KINDS.values]

REGISTERS = [
    # Identification
    register("ID", 0x000, "Block identification and version.", [
        field("MINOR", 0, 8, "RO", VERSION_MINOR, "Minor version"),
        field("MAJOR", 8, 8, "RO", VERSION_MAJOR, "Major version"),
        field("BLOCK", 16, 16, "RO", BLOCK_ID, "Block identifier"),
    ]),
    register("GEOMETRY", 0x004, "Size of this build.", [
        field("SETS", 0, 16, "RO", "build", "Sets per bank (512 full, 256 reduced)"),
        field("BANKS", 16, 8, "RO", "build", "Banks (8 full, 2 reduced)"),
        field("CORES", 24, 8, "RO", CORES, "Cores"),
    ]),

    # Control
    register("CTRL", 0x010, "Streaming, logging and memory fill enables, counter clear.", [
        field("STREAM_EN", 0, CORES, "RW", 0, "Streaming enable, one bit per core"),
        field("LOG_EN", 8, CORES, "RW", 0, "Logging enable, one bit per core"),
        field("MEM_FILL_EN", 16, 1, "RW", 0, "Prefetch misses may fetch from memory"),
        field("COUNT_CLEAR", 31, 1, "W1P", 0, "Clear every event counter and ERR_COUNT"),
    ]),
    register("LOG_STATUS", 0x014, "Log ways in use, as the maintenance engine reports them.", [
        field("WAYS", 0, 2, "RO", 0, "Log ways per bank (0 to 2)"),
        field("PENDING", 4, 1, "RO", 0, "A way is being turned into a log way"),
    ]),
    register("CFG_STATUS", 0x018, "Result of the configuration checks.", [
        field("LOG_SHARE_BAD", 0, CORES, "RO", (1 << CORES) - 1,
              "The core's log share is empty or does not fit the log capacity"),
        field("WAY_MASK_EMPTY", 8, CORES, "RO", 0, "The core's way mask leaves no way outside the log ways"),
    ]),

    # Per-core configuration
    register("WAY_MASK", 0x040, "Ways that the core's misses may allocate.", [
        field("WAYS", 0, 16, "RW", 0xFFFF, "One bit per way"),
    ], count=CORES, stride=0x8),
    register("LOG_SHARE", 0x044, "The core's share of the log lines.", [
        field("BASE", 0, 13, "RW", 0, "First log line"),
        field("LINES", 16, 14, "RW", 0, "Number of log lines"),
    ], count=CORES, stride=0x8),

    # Maintenance
    register("MAINT_CMD", 0x080, "Maintenance command. A write starts the command, "
             "a read returns the last accepted one.", [
        field("OP", 0, 3, "RW", 0, "Operation (table below)"),
        field("WAY", 4, 4, "RW", 0, "Way of a set/way flush"),
        field("BANK", 8, 3, "RW", 0, "Bank of a set/way flush"),
        field("SET", 16, 9, "RW", 0, "Set of a set/way flush"),
    ]),
    register("MAINT_STATUS", 0x084, "Maintenance engine state.", [
        field("INIT_DONE", 0, 1, "RO", 0, "The tag initialization walk has finished"),
        field("BUSY", 1, 1, "RO", 0, "A command is running"),
        field("DONE", 2, 1, "W1C", 0, "The last accepted command has finished"),
        field("ERROR", 3, 1, "W1C", 0, "The engine reported an error"),
    ]),

    # Error log
    register("ERR_STATUS", 0x0C0, "Error log state.", [
        field("VALID", 0, 1, "W1C", 0, "A record is held. Writing 1 releases it"),
        field("OVERFLOW", 1, 1, "W1C", 0, "An error was counted but not recorded"),
    ]),
    register("ERR_INFO", 0x0C4, "Source and place of the recorded error.", [
        field("KIND", 0, 4, "RO", 0, "Error kind (table below)"),
        field("CORE", 4, 2, "RO", 0, "Core"),
        field("BANK", 8, 3, "RO", 0, "Bank"),
        field("WAY", 12, 4, "RO", 0, "Way"),
        field("SET", 16, 9, "RO", 0, "Set"),
    ]),
    register("ERR_ADDR_LO", 0x0C8, "Line address of the recorded error, low half.", [
        field("ADDR", 0, 32, "RO", 0, "Line address bits 31 to 0"),
    ]),
    register("ERR_ADDR_HI", 0x0CC, "Line address of the recorded error, high half.", [
        field("ADDR", 0, 8, "RO", 0, "Line address bits 39 to 32"),
    ]),
    register("ERR_COUNT", 0x0D0, "Errors reported since the last counter clear, saturating.", [
        field("COUNT", 0, 32, "RO", 0, "Error count"),
    ]),
    register("ERR_IRQ_STATUS", 0x0E0, "Error kinds seen since the bit was last cleared.",
             [f._replace(access="W1C") for f in IRQ_FIELDS]),
    register("ERR_IRQ_ENABLE", 0x0E4, "Error kinds that raise the interrupt.",
             [f._replace(access="RW") for f in IRQ_FIELDS]),
]

# Event counters: one per field of the event structures, in declaration order
COUNTERS = [
    Counters("CORE_COUNT", 0x200, 0x80, CORES, "core", [
        ("FETCH", "Fetch requests"),
        ("SVB_HIT", "Fetches served from a valid SVB entry"),
        ("SVB_CLAIM_HIT", "Fetches that claimed a pending SVB entry"),
        ("STREAM_ALLOC", "Streams allocated"),
        ("STREAM_END_CHECK", "Streams ended because the entry at the pointer differed from the miss"),
        ("STREAM_END_BAD", "Streams ended by a log line that LOG_BAD counts"),
        ("STREAM_END_ORDER", "Streams ended by a log line of another core or lap"),
        ("STREAM_END_RANGE", "Streams ended because the next log line was not readable"),
        ("PREFETCH_ISSUED", "Prefetches issued"),
        ("PREFETCH_SKIPPED", "Log entries skipped because the SVB held the line or the core had just looked it up"),
        ("BLOCK_CONSUMED", "Streamed blocks consumed"),
        ("BLOCK_DISCARDED", "Streamed blocks discarded by replacement"),
        ("BLOCK_INVALIDATED", "Streamed blocks invalidated"),
        ("BLOCK_DROPPED", "Prefetches dropped by a bank"),
        ("LOG_ENTRY", "Retire reports logged"),
        ("LOG_ENTRY_DROP", "Retire reports dropped"),
        ("LOG_READ", "Log line reads"),
        ("LOG_WRITE", "Log line writes"),
        ("LOG_BAD", "Log lines read with an uncorrectable error or from a way that is no longer a log way"),
        ("INDEX_ISSUED", "Index updates sent toward the banks"),
        ("INDEX_DROP", "Index updates dropped by the core's full queue"),
        ("POINTER_LOST", "Index pointers of demand fetches lost before they started a stream"),
    ], "pb_core_events_t"),
    Counters("BANK_COUNT", 0x400, 0x80, MAX_BANKS, "bank", [
        ("ACCESS", "Tag pipeline accesses"),
        ("HIT", "Hits"),
        ("MISS", "Misses"),
        ("FILL", "Fills from the fabric"),
        ("WRITEBACK", "Writebacks to the fabric"),
        ("EXT_SNOOP", "External snoops"),
        ("BACK_INVALIDATE", "Back-invalidations"),
        ("INDEX_UPDATE", "Index pointer updates written"),
        ("INDEX_DROP", "Index pointer updates dropped on a full index queue, not counting updates that miss the tag"),
        ("PREFETCH_DROP", "Prefetches dropped"),
        ("PREFETCH_AGED", "Prefetches, log reads and log writes raised to demand priority by age"),
        ("TAG_CORRECTED", "Corrected tag errors"),
        ("DATA_CORRECTED", "Corrected data errors"),
        ("UNCORRECTABLE", "Uncorrectable errors"),
        ("MSHR_FULL", "Cycles with every MSHR of the bank in use"),
        ("VICTIM_NOTICE", "L1-I victim notices applied at the tags, tag misses included"),
        ("NOTICE_DROP", "L1-I victim notices dropped on a full queue or cancelled by the same core naming the line again"),
        ("PREFETCH_SKIP", "Prefetches answered with a skip because the core's L1-I holds the line"),
    ], "pb_bank_events_t"),
    Counters("FABRIC_COUNT", 0x800, 0x80, 1, "fabric interface", [
        ("REQ_READ", "ReadShared and ReadUnique requests sent for demand"),
        ("REQ_PREFETCH", "Reads sent for stream prefetches"),
        ("REQ_CMO", "CleanShared, CleanInvalid and MakeInvalid requests"),
        ("REQ_WRITE", "WriteBack and WriteClean requests"),
        ("REQ_EVICT", "Evict requests"),
        ("REQ_AGED", "Prefetch reads and writebacks sent after waiting past the aging limit"),
        ("SNOOP", "Snoops taken from the fabric"),
        ("SNOOP_DATA", "Snoop responses that carry data"),
        ("FABRIC_ID_ERROR", "Completions and beat-1 read data transfers with no live transaction"),
        ("WB_LINES", "Writeback buffer lines in use, added every cycle"),
        ("SNOOP_UNIQUE", "SnoopUnique among the snoops taken from the fabric"),
        ("WB_FULL", "Cycles with every writeback buffer line in use"),
    ], "pb_fabric_events_t"),
]

ENUMS = [ERROR_KINDS, MAINT_OPS]
