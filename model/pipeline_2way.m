-- Pipeline model, two cache ways per bank

const
  ROWS: 2;
  IDXS: 8;
  BANKS: 2;
  WORDS: 4;
  WAYS: 2;
  MAXC: 3;
  MAXW: 2;
  NUPD: 4;
  NMARK: 0;
  IQ: 2;
  NTUPLE: 3;

-- Index tuples fed to the lanes
-- Words 0, 1 and 2 of bank 0 in both rows compete for two ways.
function tuple_of(k: 0..NTUPLE-1; r: 0..ROWS-1): 0..IDXS-1;
begin
  return 2 * k;
end;
