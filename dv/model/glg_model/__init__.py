from .params import Build, FULL, REDUCED
from .slots import SlotTable, SlotSchedule, ReservedBooker, Booking, PortGrants
from .cube import CubeLayout, skew_quad, SKEWS
from .addrmap import AddressMap, PartitionMode, Target, OKAY, EXOKAY, SLVERR, DECERR
from .model import (GlgModel, ReadResult, SectorGroup, burst_beats, merge_bresp, read_bytes, write_bytes,
                    FIXED, INCR, WRAP)
from .atomics import amo_compute, amo_malformed, AMO_NAMES
from .cache import KEEP, FrameSettings, Lookup, Mode, ModeTimeline, PartitionCache, RatioController, cache_ways, ratio_masks
