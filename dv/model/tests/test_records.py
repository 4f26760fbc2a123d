from dgnmodel import Record, records
from dgnmodel.lane import TicFields


def test_header_layout():
    record = records.status(12, 4, 9, -1, 0x4000_0000, period=0x1_2345)
    assert record.header(0x1_0007) == 0x4 << 28 | 12 << 23 | 4 << 16 | 0x0007
    assert Record(1, 31, [0] * 14).header() == 0x1F8E_0000


def test_correlation_layout():
    sums = list(range(-6, 6))
    record = records.correlation(3, 0x1_ABCD, 40919, 100, 15, 19, 9, sums)
    assert record.words[0] == 0xABCD_9FD7
    assert record.words[1] == 0x0913_0F64
    assert record.words[2] == 0xFFFF_FFFA
    assert record.words[13] == 5


def test_observables_layout():
    fields = TicFields(10229, 9, 19, 0x8000_0001, 0xFFFF_FFFF, -2, 0x1_0003, 7)
    record = records.observables(15, 0xFFFF_FFFF, 0x7FFF, fields)
    assert record.words == [0xFFFF_7FFF, 0x1309_27F5, 0x8000_0001, 0xFFFF_FFFF, 0xFFFF_FFFE,
                            0x0007_0003]


def test_status_layout_and_unchecked_period():
    record = records.status(0, 1, 2, 5, 6, missed_arm=True)
    assert record.words[0] == 0x221
    assert record.masks[0] == 0xFFFF
    assert record.expect_line() == "4 0 4 00000221/0000ffff 00000005 00000006 00000000"
    assert record.matches([0xBEEF_0221, 5, 6, 0])
    assert not record.matches([0xBEEF_0231, 5, 6, 0])
