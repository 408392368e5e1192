import pyuvm
from images import MIB2
from test_top_ports import PredictorTest, large_pages, small_pages

# 1 MiB into each page, so that VA[20:12] differs from VA[29:21]
LARGE_PAGE_OFFSET = MIB2 // 2


@pyuvm.test()
class LargePagesReads(PredictorTest):
    """Four 2 MiB main-TLB hits on AR with the predictor on 4 KiB, so they need a second probe."""

    async def body(self):
        await self.prepare(predict_large=False)
        pages = [page + LARGE_PAGE_OFFSET for page in large_pages(0)]
        await self.four_ports("ar", pages, True, "four ports, AR, 2 MiB pages, predictor on 4 KiB")


@pyuvm.test()
class LargePagesWrites(PredictorTest):
    """Four 2 MiB main-TLB hits on AW with the predictor on 4 KiB, so they need a second probe."""

    async def body(self):
        await self.prepare(predict_large=False)
        pages = [page + LARGE_PAGE_OFFSET for page in large_pages(0)]
        await self.four_ports("aw", pages, True, "four ports, AW, 2 MiB pages, predictor on 4 KiB")


@pyuvm.test()
class SmallPagesReads(PredictorTest):
    """Four 4 KiB main-TLB hits on AR with the predictor on 2 MiB, so they need a second probe."""

    async def body(self):
        await self.prepare(predict_large=True)
        await self.four_ports("ar", small_pages(0), True, "four ports, AR, 4 KiB pages, predictor on 2 MiB")


@pyuvm.test()
class SmallPagesWrites(PredictorTest):
    """Four 4 KiB main-TLB hits on AW with the predictor on 2 MiB, so they need a second probe."""

    async def body(self):
        await self.prepare(predict_large=True)
        await self.four_ports("aw", small_pages(0), True, "four ports, AW, 4 KiB pages, predictor on 2 MiB")
