-- Pipeline model, formal build with one cache way

const
  ROWS: 2;
  IDXS: 8;
  BANKS: 4;
  WORDS: 2;
  WAYS: 1;
  MAXC: 3;
  MAXW: 2;
  NUPD: 4;
  NMARK: 0;
  IQ: 2;
  NTUPLE: 4;

-- Index tuples fed to the lanes
-- (0,0) and (0,4) share row 0, (0,4) and (4,4) share row 1, (0,0) and
-- (4,4) collide on both banks and evict each other, (1,1) is independent.
function tuple_of(k: 0..NTUPLE-1; r: 0..ROWS-1): 0..IDXS-1;
begin
  if k = 0 then return 0;
  elsif k = 1 then if r = 0 then return 0; else return 4; endif;
  elsif k = 2 then return 4;
  else return 1;
  endif;
end;
