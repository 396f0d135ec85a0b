# ============================================================================
# modelled.py : top-level test base that checks statuses against a model
# ============================================================================

from env.commands import describe_image, status_name
from env.model import STALE, Model
from env.tb import TopTest


class ModelledTest(TopTest):
    """Runs every command against a model of its own as well, so a test
    body can assert each status at once. The scoreboard replays the same
    commands with the traffic at the end."""

    def start_model(self):
        self.model = Model(self.num_tiles, self.tcam_entries)

    async def command(self, image):
        expected = self.model.execute(image).status
        record = await self.run(image)
        got = record.completion.status if record.completion else None
        assert got == expected, (f"{describe_image(image)}: status "
                                 f"{status_name(got) if got is not None else 'none'}, "
                                 f"model {status_name(expected)}")
        return record

    def stale(self, rule_id):
        return self.model.shadow.slots[rule_id // 256][rule_id % 256].state == STALE
